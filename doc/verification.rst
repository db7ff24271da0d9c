============
Verification
============

1. Approach
===========

The block has one transaction-level reference model, the SystemVerilog
package ``inv_model_pkg`` in dv/model. It and the top-level tests are
written from the interface specification and the top's ports only. The
hardest units (the exact path with its cuckoo engine, the ternary path,
the lookup core, the statistics lanes, control, the editor and the
exception merge) have testbenches of their own with models written from the
unit contracts. Expected values always come from a model or from an
independent implementation (scapy for the rewrites), never from the design.

Both top-level testbenches log every rule hit with the cycle its key
entered and the cycle by which it had surely left the block, and check
every STATS_READ result against the read window of the specification once
all hits up to its completion are known. The count that a read returns plus
the counts taken by earlier reads with clear must lie between the certain
hits that left at least the counting lag of the specification before its
doorbell response and the possible hits that entered before its completion
was read, and must not fall from one read to the next. A rule without hits
inside the window is therefore checked exactly.

Every testbench is module based, with tasks and bus-functional models for
AXI4-Stream (sources with line-rate pacing and bursts, sinks with random
backpressure on fixed seeds), AXI4-Lite and the lookup key port. All run in
Verilator with assertions on, from random initial state
(``+verilator+rand+reset+2``), under a cycle watchdog. A test passes only
when it prints ``TEST PASSED checks=N`` with N above zero and no error.

2. Parameter points
===================

Tests run at the points below. The runner passes the parameters to the
testbench top.

=========  =========  ============  ============  ===============
Point      NUM_BANKS  BANK_ENTRIES  TCAM_ENTRIES  TCAM_SLICE_BITS
=========  =========  ============  ============  ===============
min        2          1,024         64            8
default    4          8,192         512           8
max        8          16,384        2,048         8
slice4     4          8,192         512           4
=========  =========  ============  ============  ===============

Every top-level test of both variants runs at the minimum, default and
maximum points. The unit tests of bucket and stash crowding, FULL, kick
paths, table fill, ternary slot ranges and tie order, the initialization
sweep and the aging pass run at all three as well. The tests that run with
shorter stimulus or fewer checks at the maximum point are listed in the
known issues (section 3). The nic tests hand out rule IDs and ternary slots
from the top of their ranges downward, so the upper bits of both are
exercised at every point.

3. Testbenches
==============

The table below lists each testbench and what its tests check. The test
names and points are in each folder's tests.txt.

===========  ==================================================================
Testbench    Checks
===========  ==================================================================
fce_nic      Both ports end to end against the model: line rate with 60- to
             65-byte frames and one insert every 500 cycles (no drops, every
             frame equal to the model's, constant latency of at most 48
             cycles, printed), accounting after every test, drops by reason,
             parsing corner cases, every rewrite, exception records, late
             bursts, jumbo and oversize frames, VLAN push bursts, hitless
             updates, ternary retire, rule ID reuse, statistics under load,
             reset in mid-traffic, one rule hit on every cycle, and a delete
             with hits in flight. Paced rx beats within the timing rules of
             the specification with L4 ports in the second beat (latency
             exactly 43 cycles), one-beat frames on every cycle of both ports
             with stalled sinks, STATS_READ and aging, TOKEN_CFG refill on a
             repeated value, and the aging pass, STATS_READ latency and
             expiry windows under line rate. A bank filled to its first
             FULL takes one insert every 500 cycles under line rate, each of
             a new key with the hash of a refused one: every insert must
             complete FULL within the insert bound, no doorbell may be
             refused, at most two commands may be outstanding, and every
             installed key must still hit and count (worst and mean FULL
             latency printed).
fce_lookup   The lookup variant: the worked example of the FlowCache thesis
             (section 2.3, Tables 2 and 3), the update reservation, lane
             toggling, table fill to 90% occupancy per bank, random traffic
             and commands. Exact rule counters under six key patterns, the
             reserved action kind, event-queue overflow and the interrupt,
             two keys in three at RESERVE = 3 with STATS_READ and aging, the
             statistics credit bound, inserts at 85% fill under keys against
             the insert bound and backlog of the specification (mean and
             worst printed), the full-bank insert stream of fce_nic under
             two keys in three cycles, and the aging pass and STATS_READ
             latency against their bounds.
lookup       inv_lookup with both match paths: worked example, tie order,
             modify under hits (old or new rule, never a mix), drain before
             a delete completes, random mixed commands, reset mid-command.
             FULL from a bucket pair and stash filled with keys of one hash,
             and from a bank filled with random keys, with every rule still
             hitting and later commands completing.
exact_path   Cuckoo banks and engine: random commands under a key every
             cycle, EXISTS and FULL leaving the tables unchanged, a full stash
             with a failing kick chain, table fill, a key hit on every cycle
             while it is relocated, kick churn, reset mid-command.
tcam_path    Ternary unit: random rules and keys, BUSY on a valid slot, a
             column update under load within 1,024 cycles, also with keys
             that leave one half of every slice only the idle cycle or keep
             both halves busy, atomic write with retire, tie order, reset.
stats        Counter lanes: back-to-back hits on one rule, random mixed
             operations, lane toggling, line rate with host reads, carries,
             reset, and the proof harness's assertions. Side-operation bounds
             under the worst frame load and frame-FIFO room at the highest
             frame rates.
age          Aging sweep, expiry, event backpressure, command and scan races,
             tick skipping, idle saturation, reset, and the pass time with the
             counter unit under the worst frame load.
ctrl         Register reset values, staging and doorbell, FIFO full, in-order
             completions, queue heads, interrupt level and the clear race,
             counters, rule-op join, reset mid-operation.
ingress      Parser and drop rules for every header case, runt and oversize
             limits, MAC errors, not-ready, reset in mid-frame, back-to-back
             frames and random traffic.
key_arb      Line-rate arbitration with no discarded key, paced beats, key
             shedding, and a cycle-exact model under overload.
edit         Delay line, cut-through and store-and-forward, late and stale
             results, output FIFO admission, jumbo frames, miss policy,
             actions, TTL, checksums, the scapy cases, paced beats, the
             cut-through window and sustained frame-operation backpressure.
excp         Token buckets, record FIFO room, both ports in one cycle, bursts,
             refill, a record in the cycle of a TOKEN_CFG write, and reset.
ram, fifo    RAM and FIFO wrappers: random traffic against a model, full and
             empty, simultaneous read and write, reset mid-operation; the
             ``_asap7`` folders repeat them on the macro tiles.
===========  ==================================================================

4. Formal proofs
================

SymbiYosys proves the properties below at small sizes. Each bounded proof
states its depth in its .sby file. The same properties run as concurrent
SVA in Verilator.

================================  ===========================================
Property                          Proof
================================  ===========================================
No counter increment is lost      formal/stats, bounded, depth 24
A ternary update is atomic        formal/tcam, bounded, depth 38 and 36, with
                                  a cover task
An installed exact key hits       formal/cuckoo, bounded, depth 30 from reset
================================  ===========================================

The exact-key proof runs inv_exact_path with two banks. The solver picks
one key, rule ID and bank and drives keys, commands, slot grants and
rule-op completions within the port rules. The key counts as installed from
the cycle after its insert completes OK until a delete or modify of it is
issued, and every lookup of it in that time must hit with its rule ID
(dv/tb/exact_path/relocation_check.sv, bound into the exact_path testbench
as concurrent SVA). The tasks of formal/cuckoo are listed below. Only
``reset`` is run by ``make formal``.

===========  ====================================================  =====  ==============================
Task         Start and size                                        Depth  Result
===========  ====================================================  =====  ==============================
reset        reset, 16 entries a bank, keys in the low 16 bits,    30     pass
             free seeds
image        any reachable table image with the engine idle, 32    59     no failure in steps 0 to 20,
             entries a bank, keys in the low 6 bits, zero seeds,          stopped after 34 minutes
             search cut
idle         as image, without keys, asserting the image           51     no failure in steps 0 to 2,
             conditions whenever the engine is idle again                 stopped after 8 minutes
reach_moves  as image, must reach a four-move insert that moves    50     reached in step 44
             the tracked key while it is looked up
reach_stash  as image, must reach a stash insert while the         24     reached in step 15
             tracked key is installed
===========  ====================================================  =====  ==============================

The ``reset`` task never reaches a kick search, because at its size a
failing search reads 84 bucket pairs and steps over 256 more, some 500
cycles. The ``image`` and ``idle`` tasks are meant as the induction step
over idle states that covers every command, kick chains and stash inserts
included, with ``reset`` as the base case. Both start from any image a bank
can reach: every valid entry in its own bucket or in the stash, no key
twice, the entry count equal to the valid entries, and the checker's masks
equal to the profiles'. The tracked key may already be installed. The
``image`` task checks every lookup of the tracked key, and the ``idle``
task asserts the image conditions again whenever the engine is idle.
Lookups change neither the tables nor the engine, and slot grants are free
in both tasks, so the ``idle`` task leaves keys out. The size of 32 entries
is the smallest at which a four-move path exists, because its buckets 0, 2
and 4 lie in one half and must all differ.

Both tasks cut the kick search out. Its outputs are free, it issues no
reads, and whenever it reports a path the path must be valid against the
table. A valid path has one to four moves. Node 0 is the probed bucket of
the path's half, and every other node lies in the other half from the node
before it. Every node but the last holds a valid entry in the chosen way
whose key hashes to the next node's bucket, the last node's way is free, and
no bucket appears twice in one half. A failure may be reported at any time,
so an insert can reach the stash or FULL from any full pair of buckets.
That the real search reports only valid paths, with no read pending or in
the slot pipeline, is checked in simulation only, by
dv/tb/exact_path/search_path_check.sv, which every exact_path test binds and
which prints the number of paths it checked by length. A bounded proof of it
does not fit, because a four-move path is found only after at least 84 pair
reads.

Two reductions keep these tasks small. The engine's write-data register has
its key bits above bit 5, rule ID bits 17 to 4 and its priority tied to
zero. The engine loads that register before every table or stash write from
rows it has read, the probed key and the command, so these bits are zero,
or for the priority never compared, in every reachable state, and Yosys
then removes the same bits from the tables, stash, captures and key
pipeline. The seeds are zero. Because the CRC is linear, a seed only adds a
constant to every bucket index of a half, which renames its rows, and with
6 key bits every pair of buckets is still the home of exactly 4 keys.

The depth of 59 covers the longest command, an insert with four moves, with
every grant and completion immediate, and the ``reach_moves`` trace follows
the cycle count below exactly. The held command reaches the engine
in cycle 1. The probe returns in cycle 8 and the search hands over in cycle
10. Each move takes 7 cycles (read grant, capture 5 cycles later, write
grant), so the last move is granted in cycle 38. The commit is granted in
cycle 42 and written in cycle 45, and the engine is idle again in cycle 49,
when its slot pipeline is empty. A lookup issued up to cycle 48 has its
result compared 9 cycles later, by cycle 57, and a clocked assertion
reports in the step after the cycle it samples, so the last check falls in
step 58. Later lookups belong to the next induction step. A stash insert, a
delete and a modify end sooner, and the ``idle`` task needs the steps up to
50. A wait for a grant, a
rule op or the search stretches the run without a table write of its own,
and each table image of the run lasts at least 4 cycles, so runs with waits
show lookups the same sequence of images. This last step is argued, not
proved.

The ``image`` and ``idle`` tasks did not finish within the time of a CI
task on this machine, so they are not in formal/tasks.txt. Each step that
can see a lookup result or an idle engine took the solver one to several
minutes. Steps 0 to 20 of ``image`` check only lookups issued up to cycle
10, before the first table write of any command. Kick chains and stash
moves are therefore still checked only in simulation, by the same property
bound into the exact_path testbench, by search_path_check, by the engine's
assertions and by the relocate_hit and kick_churn tests.

5. Mutants
==========

dv/mutants.tsv lists 30 deliberate test bugs, each a one-line fault drawn by
scripts/mutants.py with shuf on a fixed random source from the lines of the
units where an operator of its fixed list applies. A line that names a
valid, ready, state, count or similar signal counts as control logic, and
each unit's draw takes half of its rows from such lines. Each fault is
applied to a copy of the tree and run against the tests named in its row.
A kill needs a failing check or the cycle watchdog in the test's log. A
build error, a crash without a failure message or a wall-clock time-out is
not a kill, and a kill counts only when the same tests passed on the
unchanged tree in the preceding ``make test``. dv/mutants_waived.txt
holds the accepted survivors with their reasons.

A survivor can instead be proved equivalent. Its row then names an eqy
file in place of a test, and ``make mutants`` runs eqy on a copy of the
tree with the fault against the unchanged tree, so the claim is checked
again on every run. Only a passing proof clears the row. M06 is cleared this
way (formal/m06). With two ports the only index that the fault leaves
unwrapped is 2, visited first when port 1 has priority. Its request bit is
out of range and its winner value truncates to port 0, the loop's default,
so the winner never changes.

6. Coverage
===========

``make test`` builds every testbench with Verilator line and cover point
instrumentation, and each passing test writes a coverage data file.
``make coverage`` merges the data of the last ``make test`` with
verilator_coverage and runs the suite first only when that data is missing,
comes from a subset, or predates a change under rtl/ or dv/. Only points in
rtl/ are counted. A line counts when a test executes it. A branch is one arm
of an ``if``, ``else if``, ``else``, ``case`` item or conditional operator.
Both figures must reach 90%. Generate blocks that no tested point builds
have no points and are not counted. Note that Verilator 5.052 does not count
the body of a function called from a continuous assignment, nor a
``return`` inside an ``if`` of a function, so such lines show as missed even
when the tests reach them. The report lists every missed line and arm in
holes.txt next to the merged data.

dv/coverage_exclusions.txt lists the lines left out of both counts, each with
its reason. Only unreachable code may be excluded, so the check fails when a
test reaches an excluded line, when an exclusion matches no point, or when a
reason is missing. A missing data file of a passing test, a data line that
does not parse, or a missing cover point table is also a failure.

The check also requires every cover point below to be hit at least once.
The points named in the RTL are ``INV_COVER`` properties of the unit. The
others are bound into the unit from dv/cover and read its ports only.

=================  =========================  ===================================
Unit               Cover point                Hit when
=================  =========================  ===================================
inv_key_arb        key_discarded              A queued key is discarded (RTL).
inv_key_arb        key_bypassed               A key is granted past an empty
                                              queue (RTL).
inv_key_arb        keys_both_ports            Both ports offer a key in one cycle.
inv_ingress        l4_ports_in_second_beat    An IPv4 header with options puts
                                              the TCP or UDP ports past byte 63.
inv_edit_disp      result_backlog             Four or more results wait for
                                              their frames (RTL).
inv_edit_disp      stale_discard              A stale result is discarded (RTL).
inv_edit_disp      ttl_expired                A frame with TTL 1 and a TTL
                                              decrement is dropped.
inv_cuckoo         insert_relocated           An insert completes after moving
                                              at least one rule.
inv_cuckoo         insert_full_stash          An insert fails FULL with a full
                                              stash.
inv_drain          drain_wait                 A rule change waits for the keys
                                              in flight.
inv_stats          hit_back_to_back           One rule is counted on two
                                              cycles in a row.
inv_excp           token_refused              A record is refused for lack of
                                              tokens or room.
inv_ctrl_seq       cmd_fifo_full              The command FIFO is full.
=================  =========================  ===================================
