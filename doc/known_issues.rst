============
Known issues
============

This list holds every test that fails, every target not yet met, every
feature not yet built and every weakness found by a probe, a review or by
reasoning. The block is not ready for release while any line below stands.

1. Failing tests
================

The tests below run in every ``make test`` and are listed in
dv/known_failures.txt, so they are reported without failing the run.

=================================  ==========================================
Test                               Reason
=================================  ==========================================
fce_lookup/random                  A TCAM_WRITE whose retire slot is invalid
                                   completes NOT_FOUND and leaves its slot
                                   unwritten, while the specification
                                   (section 9.2) says such a retire has no
                                   effect. The later result and counter
                                   mismatches of the test all miss a ternary
                                   rule the model holds and look like
                                   knock-on effects.
fce_lookup/reserve_updates         An idle rule with timeout 1 never expires
                                   while a key is offered every cycle, and
                                   still not three ticks after the keys
                                   stop, so aging does not recover after
                                   load.
fce_nic/stats_under_load           Idle rules with timeout 1 or 2 are not
                                   reported during 76,000 cycles of line
                                   rate on both ports, where about 50,700
                                   are allowed. The first expiry comes about
                                   19,800 cycles after traffic stops, so the
                                   aging scans are starved under load.
=================================  ==========================================

The two aging failures show at the minimum point. At the default and
maximum points these tests skip their aging phase (``+aging=0``) to keep
the run short, so aging under load is not checked there at all.

2. Targets not met or not measured
==================================

The figures below are the requirements' targets that were not met or not
measured. Measured figures name the make target that measured them.

=========================================  ===================================
Target                                     State
=========================================  ===================================
90% line and branch coverage               ``make coverage`` exists but was
                                           not run on the whole suite, and it
                                           is not part of CI yet.
Unbounded proofs                           The counter forwarding and ternary
                                           update proofs are bounded (depths in
                                           their .sby files). The unbounded
                                           counter proof (task ``prove``) did
                                           not finish in 3,000 s and is not
                                           run. The ternary proof runs on a
                                           reduced build (2 entries, 2-bit
                                           slices, one tree stage).
Relocation proof                           Not written. Relocation is checked
                                           by concurrent assertions in the
                                           cuckoo engine and by the
                                           exact_path/relocate_hit test.
Mutant M06                                 Survives. Believed equivalent, but
                                           the eqy proof is not done
                                           (dv/mutants_open.txt).
``make synth`` at full size                Did not finish. Only units were
                                           synthesized (doc/implementation.rst).
``make pnr``                               No layout has reached sign-off.
                                           inv_ingress reached global routing
                                           with positive setup and hold slack
                                           at both corners.
Gate-level top-level test                  Not run. inv_ingress and inv_stats
                                           netlists passed unit tests from X.
=========================================  ===================================

3. Weaknesses
=============

The points below were found by reasoning or by probes and are not covered
by a failing test.

- The ternary unit completes a TCAM_WRITE whose retire slot is invalid with
  NOT_FOUND and changes nothing, where the specification (section 9.2) says
  the retire has no effect and the write completes OK. The ternary path
  testbench checks the unit's behaviour, so only fce_lookup/random shows
  the disagreement. The unit and its testbench are to follow the
  specification.
- Idle cycles between a frame's first two beats delay its key when the
  headers reach into the second beat, so such a frame can be dropped as
  late even within line rate. Section 6.4 of the specification does not
  allow for this case.
- A TOKEN_CFG write that repeats the current value does not refill the
  bucket, because the configuration reaches the exception unit without a
  write strobe. The specification says every write refills.
- The editor's result FIFO can overflow under sustained frame-operation
  backpressure from the statistics unit beyond line rate. An assertion
  fires, but no test drives that load.
- The lookup variant also holds key_ready_o low while 32 frame operations
  are owed to the statistics unit. The specification names only reset, the
  sweep and the reservation.
- Statistics host reads and aging scans wait while a port sends a frame
  operation on every cycle, which only happens beyond line rate.
- An action kind of 3 (reserved) is treated as DROP.
- Event-queue overflow (EVT_DROPS and the overflow error bit) is not
  driven by any top-level test.
- The ternary update bound of 1,024 cycles was measured for constant and
  random keys only. A key pattern that keeps both halves of a slice busy
  could serialize them on their shared row buffer.
- At the minimum point the ternary unit uses 64 fakeram7_256x256 macros,
  each about a quarter used.
- An exact insert under two-thirds key load took up to 1,248 cycles, and a
  FULL result up to 1,438 cycles.
- The exact-path and age testbenches read some internal signals by
  hierarchical name, and the lookup-path testbench never exercises FULL.
