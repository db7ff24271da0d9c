============
Known issues
============

This list holds every test that fails, every target not yet met, every
feature not yet built and every weakness found by a probe, a review or by
reasoning. The block is not ready for release while any line below stands.

1. Failing tests
================

No test of ``make test`` is listed as failing. dv/known_failures.txt, which
would let a listed test fail without failing the run, is empty.

2. Targets not met or not measured
==================================

The table below lists the requirements' targets that were not met or not
fully measured. Measured figures name the make target that measured them.

.. list-table:: Open targets
   :header-rows: 1
   :widths: 28 72

   * - Target
     - State
   * - 450 MHz at the slow corner, every unit
     - ``make synth`` at the default point gives negative setup slack for
       ``inv_stats`` only (-698 ps). Its path is one counter-RAM
       write-enable flop driving 69 macro pins through one inverter, which
       synthesis does not buffer, and it has not yet been shown met after
       placement. The CRC of ``inv_exact`` and ``inv_cuckoo`` was rewritten
       as a balanced tree, which took them from -1,514 ps and -2,012 ps to
       +528 ps and +618 ps. doc/implementation.rst holds the unit table.
   * - Full-size synthesis (``make synth``)
     - The whole nic variant at the default point ran out of memory in the
       technology mapping step after 75 minutes on this machine. Both tops
       were synthesized at the minimum point (524,881 and 257,361 cells),
       with about -1.7 ns slack behind the serial CRC, before the CRC was
       rewritten. ``inv_exact_path``, ``inv_tcam_path`` and ``inv_lookup``
       were not synthesized at the default point.
   * - ``make pnr`` sign-off of every unit
     - Only ``inv_resolve`` is laid out and signed off (every net routed,
       no DRC violation, +998.6 ps setup and +23.5 ps hold slack at WC,
       +1,301.0 ps and +27.2 ps at BC). The first layout of ``inv_age``
       was stopped for lack of memory in detailed routing, and the second
       had not finished. The other units were not laid out, and units past
       40,000 cells have no reduced-size split yet.
   * - Gate-level top-level test
     - Started from X in Icarus, the synthesized netlists of both tops at
       the minimum point leave reset with every control output known
       (``make -C syn gls-top-reset``, 217 checks each). The smoke test on
       the ``inv_fce_nic`` netlist (``make -C syn gls-top-smoke``) has not
       completed a run.
   * - Relocation proof
     - Bounded, depth 30 from reset, at two banks of 16 entries with keys
       that differ in their low 16 bits (formal/cuckoo, task ``reset``). No
       kick search fits in that depth (a failing search takes about 500
       cycles at this size), so kick chains and stash moves are checked only
       in simulation, by the same property bound into the exact-path
       testbench. The task that starts from any reachable table image
       (``table``) did not decide within 13 minutes and is not in CI.
   * - Unbounded proofs
     - The counter forwarding and ternary update proofs are bounded (depths
       in their .sby files). The unbounded counter proof (task ``prove``)
       did not finish in 15 minutes and is not run.
   * - CI run time
     - The aims are ten minutes for ``make lint elab test`` and half an
       hour for the whole CI run. The measured figures are in the README.
       Both are above their aims, mostly from C++ compilation of the
       testbench builds and the formal proofs.

3. Reduced checks at the maximum point
======================================

The tests below run at the maximum point with shorter stimulus than at
the other points, to bound the run time.

- ``fce_lookup/table_fill`` and ``fce_lookup/insert_load`` fill one bank
  (``+banks=1``), so the 90% occupancy and the insert times at 85% fill are
  measured on bank 0 only.
- ``fce_lookup/reserve_updates`` does not time the aging pass
  (``+passes=0``). It still checks that an idle rule is reported within
  the window of the specification's tick rule.
- ``fce_nic/hitless_update`` fills the banks to 20%, so relocation under
  traffic is exercised only at the smaller points.
- ``fce_nic/stats_under_load`` runs line rate over the first 120,000
  cycles of its first pass only.
- ``fce_lookup/reserve_updates`` and ``fce_lookup/evt_overflow`` take about
  1,870 s and 400 s at the maximum point, because every aging pass visits
  133,120 rule IDs and the tick rule makes the first expiry come about
  2.9 million cycles after an insert.

4. Weaknesses
=============

The points below were found by reasoning or by probes and are not covered
by a failing test.

- A FULL result takes about 1,075 cycles under keys on two cycles of three
  (1,370 under random keys), so a host that inserts into an already full
  bank at one insert every 500 cycles builds a growing command backlog.
- The kick search issues a node read only after the previous grant and its
  rehash takes one result every two cycles, so it uses at most one of two
  consecutive free cycles.
- Discard operations of late frames may reach the statistics unit after
  later frames' hit and miss operations. Only their count is used.
- After a long overload the first frames of a port can stay late for a few
  cycles while owed discard operations drain.
- The aging pass bound of 11 x RULE_IDS cycles relies on the command
  sequencer having at most one host operation in flight.
- Room in the frame-operation FIFOs at the highest frame rates is shown by
  simulation only. The editor's frame-operation queue has less margin than
  before (hits keep 0.375 of the lane slots against 0.331 needed at line
  rate).
- A record accepted in the same cycle as a TOKEN_CFG refill is not charged
  a token.
- The insert-load test checks a backlog of at most 4 outstanding commands,
  a bound chosen by the testbench and not stated by the specification.
- The reference model counts a hit whose result came out before a
  STATS_READ doorbell as counted before that read's commit point. The
  specification gives no such timing.
- The ternary update bound of 1,024 cycles was measured for constant and
  random keys only. A key pattern that keeps both halves of a slice busy
  could serialize them on their shared row buffer.
- The exact-path, age and relocation checks read some internal signals by
  hierarchical name, and the lookup-path testbench never exercises FULL.
- Verilator does not count the body of a function called from a
  continuous assignment, nor a ``return`` inside an ``if`` of a function,
  so such reached lines show as missed in coverage. Coverage exclusions are
  kept by line number and must move with the RTL.
- The RAM tile testbench does not cover the fakeram7_256x34,
  fakeram7_64x25 and fakeregfile_32x46 tiles that the tiler can choose.
- The tiler picks, for each array, the macro of least placed area (outline
  plus its pin channel and halo), not of least outline area. On outline
  area alone deep arrays would take hundreds of small macros for about 15%
  less area.
