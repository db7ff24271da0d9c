============
Known issues
============

This list holds every test that fails, every target not yet met or not
yet measured, every feature not yet built and every weakness found by a
probe, a review or by reasoning. A failing test, a feature not yet built, a
known data corruption and a hang each block a release. The specification
asks that a release pass ``make pnr``. A layout run that missed sign-off in
two attempts may stay as an accepted deviation from that, named with its
reason in the release section of the README. Every other item below states
whether a release may carry it and why.

Every unit of the specification is built. Both variants are built and
tested at the minimum, default and maximum points and with 4-bit slices
(verification document, section 2). Of the first item of the
specification's later work, IPv6 and VXLAN keys from a programmable parser,
the 512-bit key is built through every unit, and the programmable parser,
its graph registers with commits and the editor on IPv6 and tunneled
frames are built and tested at the top level. Release 2.0 still needs the
closing runs listed below (synthesis, layout, mutants, proofs and the
mark), and the ID register still reads release 1.0.

1. Failing tests
================

No test fails. In the latest run of .ci/run with the parser (section 2,
CI run time), all 414 tests of ``make test`` passed, and
dv/known_failures.txt lists none.

A soak ran every test of both tops at the minimum point on seeds that CI
does not use, 1001 to 1090 for the 45 nic tests and 1001 to 1114 for the
26 lookup-variant tests (4,050 and 2,959 runs). It called the binaries that
dv/run_tests.py builds with ``+test`` and ``+seed``, because no make target
takes a seed. No run reached its cycle watchdog, and no result of the
design differed from the model. The soak found the seeds below, on which a test's random rules broke an assumption of its own
expected values. In every one of them the design's results equaled the
model's, so all were faults of the testbench, and they are fixed. The first
seeds found of each test stay in tests.txt as named tests
(``command_errors_seed1002`` and ``command_errors_seed1003`` of fce_nic,
``spec_register_order_seed1002``, ``spec_register_order_seed1005`` and
``spec_counter_wrap_seed1047`` of fce_lookup), and they now pass. In the
first four of them, two random flows or keys shared in_port and the
destination /24, the fields that bank 1 of the standard profiles keeps.

- ``fce_nic/command_errors``, seeds 1002, 1003, 1004, 1025, 1038, 1050,
  1055, 1062, 1065, 1072, 1081 and 1090. The bank 1 probe rule (priority
  200) also took the frames of the exact rule (seed 1002) or of the flow
  used by the refused commands (seeds 1003 and 1004). The test expected 6
  packets on the probe rule and read 10, and at seed 1002 the exact rule
  gained no packet after its modify. The probe flow is now drawn again
  until the model masks it in bank 1 to a key that no other frame of the
  test has, and the flow of the refused commands until bank 0 holds no
  entry for it.
- ``fce_lookup/spec_register_order``, seeds 1002, 1005, 1011, 1014, 1023,
  1034 and 1050, and seed 2027, found when seeds 2001 to 2030 were run on
  the test before the fix. At seed 1002 two of the four rules of the write
  order step shared their bank 1 masked key and the fourth insert completed
  EXISTS, and at seed 1005 the keys of the third rule hit the second, which
  had the higher priority. The STATS_READ results then differed from the
  counts that the test expected. Each rule is now drawn again until the
  model gives it its own key and leaves every earlier key that it matches
  to that key's rule.
- ``fce_lookup/spec_counter_wrap``, seeds 1047 and 1111. One ternary rule
  of the port counter step had a random mask of only 17 bits, and every one
  of the 300 keys hit a rule. MISSES, preloaded 16 below 2^32, received no
  miss and did not wrap, so the wrap check failed. The step now adds random
  keys that the model says miss until at least 16 of the offered keys miss.

A second soak ran every seeded test of both tops at the default point on
seeds 2001 to 2015 (1,005 runs, on the code before the release). No run
reached its cycle watchdog and no design result differed from the model.
One test failed on one seed, a fault of the testbench of the same kind as
above: ``fce_lookup/register_map`` at seed 2013 draws the key of its idle
rule at random, and in that run the masked key was already in its bank,
so the insert completed EXISTS, as the model expects, and the test's
expiry checks that follow it failed. The test now draws the idle key
again until the model says its bank does not hold it. With the 512-bit
key the first draw at seed 2013 is already free, so the fix was shown on a
testbench copy that forces the first draw onto an installed key: the test
passes after two draws, and fails with EXISTS without the redraw.

Each fixed test logs how many draws it rejected. It passes at the minimum
and default points on its CI seed and on every seed above, and at the
minimum point on seeds 2001 to 2030. On a seed without a rejected draw its
stimulus and checks are those of the test before the fix.

2. Targets not met or not measured
==================================

The table below lists the specification's targets that were not met or not
fully measured. Measured figures name the make target that measured them.

.. list-table:: Open targets
   :header-rows: 1
   :widths: 28 72

   * - Target
     - State
   * - 450 MHz at the slow corner, every unit
     - ``make synth`` gives positive setup slack for every unit synthesized
       at the default point, ``inv_exact_path`` (+817.0 ps),
       ``inv_tcam_path`` (+1,194.4 ps), ``inv_lookup`` (+697.8 ps) and
       ``inv_cuckoo`` (79,970 cells, +618.1 ps) included. These four runs
       predate the pipelined kick search and the ternary slice and action
       RAM fixes. The parts of the pipelined kick engine,
       ``inv_cuckoo_seq``, ``inv_cuckoo_search`` and ``inv_cuckoo_slots``,
       meet 450 MHz alone at the default point (+534.6 ps, +822.3 ps and
       +600.9 ps, ``make -C syn synth-one``). On the release RTL both
       variants meet 450 MHz whole, at the default point (nic +464.1 ps,
       lookup +764.3 ps, ``make synth``) and at the minimum point (nic
       +184.5 ps, lookup +713.1 ps, ``make -C syn gls-top``). At the maximum point every part
       whose logic grows with the table sizes meets 450 MHz (``make -C syn
       synth-max``, implementation document, section 5.5), after the action
       RAM write data and the ternary slice enables were fixed in the RTL
       (-6,813.8 ps to +1,210.7 ps and -1,085.5 ps to +453.6 ps, ``make -C
       syn synth-one``). The full flags of the kick search keep +122.3 ps
       there, the smallest slack. Slack after layout is known only for the
       runs in the next rows. The implementation document holds the
       tables. The target is met at synthesis. A release may carry the older figures of
       the four larger units, because each of their parts was synthesized
       again alone after them, at the maximum point or for its layout, and
       meets 450 MHz.
   * - 450 MHz and layout with the 512-bit key and the parser
     - The units that the key changed meet 450 MHz at synthesis alone
       (``make -C syn synth-one``, implementation document, section 5.7):
       ``inv_exact_path`` +939.5 ps, ``inv_cuckoo`` +568.8 ps, ``inv_tcam_path``
       +1,194.2 ps, ``inv_ctrl`` +424.6 ps and ``inv_excp`` +468.6 ps at the
       default point, and ``inv_exact`` +854.8 ps at the minimum point. Of
       the parser work, ``inv_parse_step`` with the L2 step (+374.6 ps),
       ``inv_parse_graph`` (114,619 cells, +296.1 ps), ``inv_edit_rewrite``
       (+611.1 ps) and ``inv_edit_disp`` (+483.7 ps) meet it alone (section
       5.8). The synthesis of ``inv_ingress`` with its ten stages was
       stopped after 65 minutes in technology mapping, so the parse stage
       in place, behind its copy and window multiplexers, is not timed.
       The layouts on this RTL are listed in the row on port budgets
       below. Not yet run on this RTL: ``make synth`` of both variants and
       the maximum point. ``inv_excp`` (63,195 cells), ``inv_cuckoo`` and
       ``inv_parse_graph`` are past 40,000 cells, and ``inv_ingress`` with
       the ten parse stages is about 512,000 cells a port, so the layout
       scope must be revisited (implementation document, section 5.10). A
       release may not carry this.
   * - 450 MHz with 4-bit slices
     - ``make -C syn synth-slice4`` synthesizes the ternary parts that take
       the slice width at 4-bit slices with 512 entries and with 2,048
       entries, the largest legal combination, and ``make -C syn report-one
       STAGE=synth`` times them under the composed port budgets
       (implementation document, section 5.11). ``inv_tcam_slice`` meets
       450 MHz at both (+273.3 ps with its arrays in flops, and +246.1 ps
       at 2,048 entries on 16 macros). ``inv_tcam_match`` is synthesized at both (147,504 and
       571,609 cells) but not timed: the timing report of each was stopped
       in two attempts, after 105 and 70 minutes at 512 entries and after
       67 and 21 minutes at 2,048 entries, while the timer worked through
       the 65,536 and 262,144 slice match inputs. This is listed as a miss
       after two attempts. The priority tree and
       the updater take no slice width, so their netlists are those of the
       8-bit runs. No layout is made at 4-bit slices. A release may not
       carry an untimed build option.
   * - Full-size synthesis (``make synth``)
     - Met at the default point. ``make synth`` synthesized both variants
       on the release RTL and both meet 450 MHz: nic 1,185,007 cells,
       1,120 macros, +464.1 ps, and lookup 931,521 cells, 977 macros,
       +764.3 ps (37 minutes, 5.5 GB peak, implementation document,
       section 5.3). Neither variant is synthesized whole at the maximum
       point, which would need about three hours and more than 10 GB
       each. Its parts are synthesized there instead (row above), under
       the port budgets that did not compose (row below), so a release may
       not carry this until they are timed again under the composed
       budgets.
   * - Port budgets that compose
     - The budgets under which the layouts of the next row were signed off
       gave each side of a port 70% of the period and left 131 ps of hold
       delay to neither side, so they did not compose.
       ``syn/constraint.sdc`` gives every connection one arrival time for
       both sides, a wire allowance and a hold budget shared by both
       sides, with rows of their own for the 51 outputs that depend on
       inputs within the cycle, and it stops on budgets that break either
       rule. Signed off under these budgets at WC and BC (``make -C syn
       pnr-one``, implementation document, section 5.10), 17 runs:
       ``inv_age``, ``inv_cuckoo_fill``, ``inv_stats`` and
       ``inv_tcam_prio`` at the minimum point, and ``inv_edit_disp``,
       ``inv_edit_excq``, ``inv_edit_line``, ``inv_edit_ofifo``,
       ``inv_exact_issue``, ``inv_key_arb``, ``inv_lookup_cmd``,
       ``inv_nic_route``, ``inv_pipe_port``, ``inv_profile``,
       ``inv_resolve``, ``inv_tcam_slice`` and ``inv_tcam_upd``.

       Missed after two attempts, each with its best figure:

       - ``inv_tcam_match`` at the minimum point, WC setup -6.0 ps on the
         slot read from ``op_slot_i`` and ``op_retire_slot_i`` to the slot
         and retire rules (10 to 12 levels)
       - ``inv_lookup_action`` at the minimum point, WC setup -109.1 ps on
         the global routes at the key registers behind ``key_i``, after a
         first attempt whose global routing overflowed
       - ``inv_exact`` at the minimum point, whose 12,950 hold buffers
         after the clock tree (BC hold -21.1 ps) could not be placed

       Missed in one attempt, with no second attempt for time:

       - ``inv_ctrl``, WC setup -79.6 ps in recovery from ``rst_ni``, with
         -48.4 ps from ``tables_ready_i`` and -38.0 ps at the graph write
         data
       - ``inv_excp``, WC setup -66.4 ps from ``hdr_valid_i`` to the key
         FIFO write enable and -37.4 ps in recovery from ``rst_ni``
       - ``inv_cuckoo_search``, WC setup -43.4 ps from the pair select to
         its read rows
       - ``inv_edit_shift``, WC setup -17.0 ps in recovery from ``rst_ni``
         and from ``frame_valid_i`` to the frame FIFO write enable
       - ``inv_cuckoo_slots``, WC setup -37.9 ps after the clock tree at
         ``acc_write_a_o`` with 15,765 hold buffers, not routed

       ``inv_edit_rewrite`` and ``inv_cuckoo_seq`` were not laid out under
       these budgets for time.

       Most of the misses share one cause. The budgets refer inputs to the
       latest clock pin of a unit and outputs to its earliest, so the clock
       spread of a unit is taken from every path through its ports, on
       both sides. The units with macros or very wide ports had spreads of
       66 ps (``inv_excp``) to 326 ps (``inv_exact``) at WC, and a reset
       that reaches thousands of flops from an input with the default
       arrival time takes most of the period in its buffer tree.
       ``inv_cuckoo_search``, with a spread of 32 ps, misses on a path of
       15 levels that detailed routing made 46 ps longer than on its
       global routes. The mends are in the RTL and the clock tree:
       registers at the ports that carry wide or late paths, no reset on
       wide data registers, and clock trees with less spread for the units
       with macros (implementation document, section 5.10, lists the mend
       for each run).

       ``inv_ingress`` cannot be laid out whole with the ten parse stages
       (about 512,000 cells a port) until the parser is split into runs of
       its own, and ``inv_parse_graph`` (114,619 cells) is in no layout
       run. Its paths between two ports of ``inv_ctrl`` and its graph to
       the parse steps are budgeted by connection rows. A run that missed
       in two attempts may stay as a deviation named in the README release
       section, but the runs missed in one attempt and the parser not laid
       out are open, so a release may not carry this.
   * - ``make pnr`` sign-off of every run
     - The sign-offs in this row were made under the port budgets that did
       not compose (row above). The port delays are referred to each unit's own clock pins, the
       earliest or the latest at each corner, whichever makes the check at
       hand harder (implementation document, section 2.2), so every run was
       laid out again. Signed off with the port references on the release
       1.0 RTL (every net routed, no DRC violation, no negative slack at WC or
       BC, ``make -C syn pnr-one``, routed databases timed again by ``make
       -C syn report-one STAGE=final``): all 28 runs. Among them
       ``inv_edit_ofifo`` in its second attempt (198 hold buffers against
       10,755 under the earlier port model), ``inv_stats`` at the minimum
       point in its third, with its tiles in mirrored pairs (997 hold
       buffers, BC hold +10.4 ps), ``inv_exact`` at the minimum point in
       its second (3,353 hold buffers, WC setup +80.0 ps, 18.3 GB peak),
       ``inv_lookup_action`` at the minimum point in its sixth, on its
       grouped write data, with its macros counted at the utilization
       target (854 hold buffers, WC setup +793.7 ps, BC hold +12.3 ps,
       15.1 GB peak, where the earlier port model stopped at the buffer
       cap with 14,180 and still missed hold by 64.0 ps), ``inv_ctrl`` in
       its third, on the release 1.0 ID value (737 hold buffers, WC setup
       +55.4 ps, BC hold +10.6 ps) and ``inv_excp`` in its first (2 hold
       buffers, WC setup +446.0 ps, BC hold +14.4 ps). The timer keeps one
       reference pin per port, and the earlier flow had left one check of
       each port made against the nearer pin. Timed again with the
       references of each check, no signed-off run changed a hold figure
       and none lost its sign-off.

       ``inv_cuckoo_slots`` signed off in its third attempt, with its
       13,367 pins at least 64 nm apart in a core of 137 um (30,527
       cells, WC setup +317.7 ps, BC hold +23.0 ps). In its second, with
       its pins on every track of M4 to M7, detailed routing had left 9
       violations between neighbouring pins at the die edge. The core of
       a unit with macros is sized from its cells and macro rows
       (implementation document, section 2.4).
   * - ``make pnr`` gate-level step
     - ``make pnr`` runs ``gls-top`` once, then the testbenches of
       ``inv_ingress`` and ``inv_stats`` on their routed netlists. On the
       release RTL ``make -C syn gls-top`` passed: both tops leave reset
       from X with every control output known and read the ID value of
       release 1.0 (217 checks each), and the flattened nic netlist passes
       the smoke test (1,772 checks, as on the RTL). The routed
       ``inv_stats`` netlist of its signed-off layout passes its testbench
       (72 checks, ``make -C syn gls-one``), and so does the routed
       ``inv_ingress`` netlist of its layout with the port references
       (43 checks, ``make -C syn gls``). ``make pnr`` has not been run as
       one command, which is 28 layouts in a row. Its runs were each taken
       by ``make -C syn pnr-one`` and its gate-level steps by their own
       targets. A release may carry this, because every step of the target
       was run on the release RTL and passed.
   * - Logic outside the layout runs
     - The reset synchronizer of each top (two flops) is in no layout run,
       because every unit laid out alone receives an already synchronized
       reset. A release may carry this, because the only timing exception
       is the arc from ``rst_ni`` into those two flops, and every unit
       times its own reset input with the port delays of the flop output
       that drives it (implementation document, section 2.3). ``inv_age``,
       ``inv_stats``, ``inv_exact``, ``inv_tcam_prio``, ``inv_tcam_match``,
       ``inv_lookup_action`` and ``inv_cuckoo_fill``, which grow with the
       table sizes, are laid out at the minimum point only
       (implementation document, section 4.1). ``inv_age`` was tried at the
       default point first, and both attempts there failed in detailed
       routing. The specification allows a design past 40,000 cells to be
       laid out at reduced sizes, and every one of these parts meets
       450 MHz at synthesis at the maximum point (implementation document, section 5.5), so a release may carry this as well.
   * - Relocation proof
     - Bounded, depth 30 from reset at two banks of 16 entries (task
       ``reset``), depth 27 from an insert waiting for the kick search over
       any reachable table image at 32 entries a bank (task ``kick``), and
       depth 15 to 24 from the read of any later move of a chain, split by
       the lookup's issue cycle (tasks ``chain_early``, ``chain_late``,
       ``chain_last`` and ``chain_final``), all in CI (formal/cuckoo).
       Every kick and chain task checks that the next move's capture sees
       its start image changed only in the way just written, so the start
       conditions of each chain task follow move by move from the image of
       the ``kick`` task. The commit of a four-move chain and a later
       relocation, each followed by a compared lookup, lie inside these
       bounds (tasks ``chain_commit`` and ``chain_relocated``, outside CI).
       The proof is bounded per move, not unbounded. The starting image
       rests on the image conditions at idle, whose task (``idle``) has not
       finished. The step from a move read with the previous write still in
       the slot pipeline to the idle pipeline at which a chain task starts,
       and the reductions to one bank, one lookup, the lookup windows and
       the earliest grants, are argued, not proved. The ties leave a model
       that the SMT back end refuses, so the cut tasks run on abc only,
       which would report a failure without a trace. Every task in CI
       passes. A release may carry the argued steps, because the same
       property is bound as concurrent SVA into every exact_path test
       (relocation_check), where ``relocate_hit`` and ``kick_churn`` run
       whole kick chains on the unreduced unit, and no test has failed it.
   * - Kick search proof
     - formal/cuckoo_search, task ``eager`` (depth 40, in CI), proves that
       the pipelined search hands over only valid paths of one to four
       moves when reads are issued and returned as early as allowed, and
       task ``walk`` (unbounded, induction of depth 2, in CI) proves for
       any read timing that a failed search reports only after every pair
       of levels 0 to 3 has passed the check stage or been skipped, with no
       read outstanding. With free read timing the path proof reaches depth
       23 (task ``paths``, outside CI). The check that a failed search
       missed no valid path (task ``complete``, depth 92, run by ``sby -f
       search.sby complete`` in formal/cuckoo_search, outside ``make
       formal``) showed no failure in steps 0 to 75 and did not finish, and
       its induction step did not finish at depths 1 to 7, so that the node
       lists and the check stage compute the right children from the table
       is checked in simulation only. A release may carry this, because
       search_path_check, bound into every exact_path test, checks every
       failed search against a shadow of the table for a valid path of up
       to four moves, and the ``walk`` task proves the control half of the
       check for every depth.
   * - Unbounded proofs
     - The counter forwarding and ternary update proofs are bounded, at
       depth 24 and at depths 38 and 36 (their .sby files and the
       verification document, section 4). The unbounded counter proof (task
       ``prove``, run by ``sby -f stats.sby prove`` in formal/stats,
       outside ``make formal``) did not finish in 15 minutes and is not
       run. A release may carry this, because the specification asks for
       proofs at small sizes, and the bounded proofs, with their depths,
       run in CI.
   * - CI run time
     - The specification aims at ten minutes for ``make lint elab test`` and
       at half an hour for the whole CI run, and the project keeps the run
       within 120 minutes on two cores. The last .ci/run, on a clean clone
       with an empty HOME on all eight CPUs, beside one layout for its
       first 29 minutes, passed in 2,144 s: ``make lint elab test``
       1,769 s (414 tests, 32 builds), ``make mutants`` 358 s (34 rows,
       every one killed, proved equivalent or waived), ``make formal``
       500 s (4 jobs, beside the other steps) and ``make coverage`` 11 s
       (98.1% of 3,265 lines, 98.8% of 1,220 branches). That run misses
       the half-hour aim by 5.7 minutes, and the run before it, beside
       layouts as well, met it in 1,666 s. The ten-minute aim is missed.

       On two CPUs (``taskset -c 0,1``, clean clone, empty HOME), with
       layouts on the other six CPUs, ``make lint elab test`` took 4,573 s
       (415 tests passed, 4,765 s of build and 3,951 s of test CPU). The
       run was stopped in ``make mutants`` to free memory for a layout, and
       its remaining steps were run in the same clone on the same two CPUs:
       ``make mutants`` 1,599 s (34 rows), ``make formal`` 786 s (4 jobs)
       and ``make coverage`` 15 s (98.1% of lines, 98.8% of branches). The
       steps add up to 6,979 s (116.3 minutes), within the project's limit
       of 120 minutes by 3.7 minutes. The longest test of that run,
       ``fce_nic/event_overflow`` at the default point (554 s), then moved
       to ``make regress``, which takes about 4.6 minutes off a two-core
       run. The whole run was not measured in one go, and the margin is
       small, so a release may not carry it until it is.

3. Reduced checks at the maximum point
======================================

``make test`` runs four top-level tests at the maximum point and no unit
test there, and ``make regress`` runs every test there (README, Build and
test). In ``make regress``, ``fce_lookup/table_fill`` fills one bank
(``+banks=1``) and ``fce_lookup/table_fill_all_banks`` all eight, and
``exact_path/random_ops``, ``tcam_path/random_ops`` and
``lookup/random_mixed`` run 300 operations, 12 operations and 100
commands at the maximum point.

``make regress`` runs the maximum-point tests that left ``make test`` at
full length, among them the timed aging pass of
``fce_lookup/reserve_updates`` (2,158 s of wall time in the whole ``make
regress`` below), the
insert load over all banks of ``fce_lookup/insert_load``, the 40% fill of
``fce_nic/hitless_update`` and the whole pass of
``fce_nic/stats_under_load``. A release may carry the shorter runs,
because the same tests run at full length at the other points and
``fce_lookup/table_fill_all_banks`` fills every bank at the maximum
point.

``make regress`` was run whole on the release code (README, Build and
test) and passed all 440 tests, among them the 21 maximum-point runs of
the specification trace tests, which are in ``make regress`` only (``make
regress TESTS='/spec_.*/max'`` runs them alone).

4. Weaknesses
=============

The points below were found by reasoning or by probes and are not covered
by a failing test. Each says why a release may carry it.

- A custom graph may give a TCP or UDP state a header length shorter than
  the checksum position. A frame that ends before the checksum then gets
  its port edit without the checksum update, because the frame's end is
  checked against the header length only. The specification states the
  limit (section 5.3), and the reset graph and the IPv6 and VXLAN graph
  give 20 and 8 bytes, so a release may carry it.
- Beats that come later than rule 1 of the stream rules allow are read as
  zero by the parse steps that the fixed schedule runs before them. Such
  input breaks the stream rules, and the specification leaves the frame's
  key unspecified (section 2.3). The frame is still classified, delivered
  and counted as one frame, which ``fce_nic/spec_counter_wrap`` checks for
  a last beat 1,500 cycles late, so a release may carry it.
- The editor takes the old values of the DSCP, the IPv4 addresses and the
  L4 ports for its checksum updates from the key, not from the frame. This
  holds because the key fields are extracted from the same header bytes
  that the parse summary points at. ``fce_nic/rewrite_v6``,
  ``fce_nic/rewrite`` and the scapy cases check the checksums of every
  edited frame, and tshark finds none bad.
- A graph register write whose AXI4-Lite write is accepted before a commit
  completes and answered after it is decided by the cycle in which the
  block carries it out. The top-level test accepts either answer for such
  a write, as long as the read back agrees with the answer given, so the
  exact cycle of that boundary is checked only in the unit
  (``parse_graph/commit_busy``).

- Discard operations of late frames may reach the statistics unit after
  later frames' hit and miss operations. Only their count is used, by the
  drain. A discard operation changes no counter, and the hit and miss
  operations of a port stay in frame order, so a drain still ends only after
  every frame looked up before its commit point has been counted.
- After a long overload the first frames of a port can stay late for a few
  cycles while owed discard operations drain. The specification allows this
  for input beyond line rate (section 6.4). Such frames are dropped whole
  and counted in DROP_LATE, so the accounting identities hold, and with
  input within line rate no frame is late.
- The aging pass bound of 11 x RULE_IDS cycles relies on the command
  sequencer having at most one host operation in flight. The sequencer runs
  one command at a time and sends a host operation only after the previous
  one has been answered, so this holds by design. The bound itself is
  argued, and the worst pass measured takes 91% of it (below). A release
  may carry this, because the tests that time the aging pass check every
  timed pass against the bound, and none has exceeded it.
- Room in the frame-operation FIFOs at the highest frame rates is shown by
  simulation only. The editor's frame-operation queue has less margin than
  before (hits keep 0.375 of the lane slots against 0.331 needed at line
  rate). That is a margin of about 13%, and the line-rate tests
  (``fce_nic/line_rate``, ``line_rate_paced`` and ``accounting_paced``)
  check that no frame is late. A frame that found no room would be dropped
  whole as late and counted, and no queue would overflow.
- The ternary update bound was measured under constant, random and
  starving key patterns (786 cycles worst against 1,024, ``make test``).
  With the 512-bit key ``tcam_path/update_time`` gives 794 cycles at the
  default and maximum points under a constant key, with 230 cycles of
  margin, while ``update_worst`` still gives 786.
  That no key pattern at two keys in three cycles does worse is argued
  from the walker's schedule. An exhaustive search over the slice's walker
  states at up to 32 rows, not at the 128 rows of a half, found no worse
  pattern, but the search is not kept in the repository. The bound is
  argued, not proved, and the worst case measured
  (``tcam_path/update_time``) leaves 230 cycles of margin. A release may
  carry this, because no measured pattern comes within 230 cycles of the
  bound, and a slower update would delay only its completion, never a key,
  as table updates use only cycles without a key and a ternary update
  commits at one lookup cycle (specification, sections 9.3 and 10.1).
- The exact-path, age and relocation checks, and the collision count of
  ``fce_lookup/spec_age_collision``, read some internal signals by
  hierarchical name. This ties the testbench to RTL names and is a limit of
  the testbench, not of the design. A renamed signal fails the build.
- Verilator does not count the body of a function called from a
  continuous assignment, nor a ``return`` inside an ``if`` of a function,
  so such reached lines show as missed in coverage. Coverage exclusions are
  kept by line number and must move with the RTL. These are limits of the
  coverage tool. They can only lower the figures (99.4% of lines and 98.5%
  of branches), and an exclusion left behind fails the check when it matches
  no point or when a test reaches its line.
- The bus models of the top-level testbenches do not check the first clock
  edge of a run. A flop behind a synchronized reset whose synchronizer
  starts low sees no falling reset edge in simulation and keeps its random
  start value until that edge, although in silicon the asynchronous clear
  acts on the level. From the second edge on every check applies. This is
  a limit of the simulation at time zero, not of the design.
- At the tops an access in the first cycle after reset is offered only
  after one reset in mid-traffic of each top, by ``reset_mid_traffic`` (a
  register write in the nic, whose read is offered during reset, and a
  read and a write in the lookup variant) and by ``reset_doorbell`` (a
  doorbell in both). The reset window is sampled at clock edges only. This
  limits the number of reset cases tested, and the rule for such an access
  (specification, section 13.2) is checked in both tops.
- At the maximum point the write-data flop of each counter lane drives 65
  macro pins and the forward select of stage 3. The worst setup slack of
  ``inv_stats`` at synthesis at the maximum point is +737.3 ps (``make -C
  syn synth-max``), so that path keeps at least as much. This is a timing
  margin, not a fault.
- The aging pass of the age unit under its worst load takes 10.0 x
  RULE_IDS cycles at the maximum point, 91% of the bound
  (``age/pass_load``, ``make test``). The bound is met with a margin of 9%,
  which is why a release may carry it.
- The gate-level reset check cannot catch a control flop without reset
  whose input is known one cycle after reset starts. This is a limit of the
  check, not a fault found in the design.
- The kick search reads the full flag of every bucket from
  ``inv_cuckoo_fill``, which holds one flag per bucket of every bank in
  flops with eight read ports. It takes 67,324 cells at the default point
  (``make -C syn synth-one``), more than the rest of the search, and
  234,146 cells for its 32,768 flags at the maximum point, where its worst
  setup slack at synthesis is +122.3 ps (``make -C syn synth-max``). These
  are area and timing figures, and no statement of the specification
  depends on them.
- The registers show no count of commands queued or executing, so
  ``fce_nic/full_insert``, ``fce_lookup/full_insert`` and
  ``fce_lookup/insert_load`` count doorbells answered minus completions
  read, which is high by the polling delay. The FULL latency is taken from
  the rise of ``irq_o``, or from the completion read where no rise is seen.
  Both figures are taken late, so each check is stricter than the
  specification, and the limit is one of the testbench.
- The counting lag of 64 cycles in the STATS_READ window is argued from
  the credit and lane rules and not proved. The longest lag seen is 19
  cycles at the minimum point and 9 at the default point
  (``fce_lookup/credit_window``, RESERVE = 0). In the nic the longest lag
  seen is 8 cycles at the minimum and default points (``fce_nic/overload``).
  In ``fce_nic/stats_edge`` the hit of a lone cut-through or back-to-back
  store-and-forward frame, the earliest store-and-forward frame included,
  was missing from reads answered 4 cycles before its completion and
  present in reads answered in the cycle of its completion. Both results
  lie inside the read window (specification, section 11.1), and the
  longest lag measured uses less than a third of the bound.
- The register header gives the ID block field as a mask and shift but
  not its value (0x494E56 is ``INV_FCE_ID_VALUE`` shifted right by 8), no
  mask for the 10 valid bits of CMD_ACT7, and no width macro for the key
  of an exception record, and ``make regs`` does not ask for one. A key or
  action field that crosses a 32-bit word is packed by the driver. None of
  these changes a value that the header gives, and ``make regs`` checks
  every value it gives, so a release may carry them.
- The tiler picks, for each array, the macro of least placed area (outline
  plus its pin channel and halo), not of least outline area. On outline
  area alone deep arrays would take hundreds of small macros for about 15%
  less area. This is a choice of the layout flow, and no statement of the
  specification depends on it.
- The specification traces of the verification document (sections 3.2
  and 3.3) check every statement but one, eight of them in part (nic rows
  29, 34, 132 and 141, lookup rows 21, 85, 97 and 114). The top-level tests
  do not count the inserts that move an entry under traffic (nic rows 34
  and 132, lookup rows 21 and 85), which ``exact_path/relocate_hit``
  checks in the unit. The nic trace does not check that an
  idle count holds at 65,535 (row 152), which
  ``fce_lookup/spec_counter_wrap`` checks on the same aging unit. No test
  of the lookup variant reads the evt cause after a pop that leaves an
  event queued, which ``fce_nic/spec_error_clear`` reads on the same
  control unit. A release may carry these, because each part left open in
  one variant is checked in the other on the same RTL. An expiry event
  queued after a delete's completion is resolved at the top only to within
  one STATUS read (reads back to back, at most 4 cycles apart in the nic and
  8 in the lookup variant), because the specification does not say which
  cycle of an access a read samples. The rise of ``irq_o`` on a queued
  event is timed against the reads that saw the queue empty and full, and
  in every timed rise ``irq_o`` rose at least 2 cycles before the latest
  allowed cycle, so an ``irq_o`` up to 2 cycles slower would still pass.
  Both are limits of what the tests resolve, not faults of the design.
- A fault planted against the trace tests is not caught (A11 in section
  5.1 of the verification document): an EXACT_DELETE that completes
  without waiting for its age operation. The completion also waits for the
  commit to settle and for the drain, which in every delete of
  ``fce_lookup/spec_age_collision`` ended at least 12 cycles after the age
  entry was written, so the fault has no effect at the ports. The margin
  was measured before ``inv_ctrl`` registered the rule operation, which
  writes the age entry one cycle later and leaves about 11 cycles. A release
  may carry this gap of the tests, because the design does wait for the
  age operation before it completes the delete, and the later waits for
  the commit and the drain hide the order from every test at the ports.
- The statements counted from hierarchical preloads (the 32-bit and 64-bit
  wraps and the idle count saturation) rest on the testbench writing the
  register or RAM model by name, so a renamed instance fails the build
  rather than the check. This is a limit of the testbench, and it cannot
  let a check pass unnoticed.
- A frame whose DROP rule carries a tag push needs the editor input FIFO
  room of a push, so beyond line rate it can be late where the same frame
  with no push would be classified and counted in DROP_ACTION. The
  specification lets overload decide which frames are late (section 6.4),
  and the identities of section 6.6 hold either way, so a release may
  carry it.
