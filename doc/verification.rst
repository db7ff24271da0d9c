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
             with hits in flight.
fce_lookup   The lookup variant: the worked example of the FlowCache thesis
             (section 2.3, Tables 2 and 3), the update reservation, lane
             toggling, table fill to 90% occupancy per bank, random traffic
             and commands.
lookup       inv_lookup with both match paths: worked example, tie order,
             modify under hits (old or new rule, never a mix), drain before
             a delete completes, random mixed commands, reset mid-command.
exact_path   Cuckoo banks and engine: random commands under a key every
             cycle, EXISTS and FULL leaving the tables unchanged, a full stash
             with a failing kick chain, table fill, a key hit on every cycle
             while it is relocated, kick churn, reset mid-command.
tcam_path    Ternary unit: random rules and keys, BUSY on a valid slot, a
             column update under load within 1,024 cycles, atomic write with
             retire, tie order, reset.
stats        Counter lanes: back-to-back hits on one rule, random mixed
             operations, lane toggling, line rate with host reads, carries,
             reset, and the proof harness's assertions.
age          Aging sweep, expiry, event backpressure, command and scan races,
             tick skipping, idle saturation, reset.
ctrl         Register reset values, staging and doorbell, FIFO full, in-order
             completions, queue heads, interrupt level and the clear race,
             counters, rule-op join, reset mid-operation.
ingress      Parser and drop rules for every header case, runt and oversize
             limits, MAC errors, not-ready, reset in mid-frame, back-to-back
             frames and random traffic.
key_arb      Line-rate arbitration with no discarded key, and a cycle-exact
             model under overload.
edit         Delay line, cut-through and store-and-forward, late and stale
             results, output FIFO admission, jumbo frames, miss policy,
             actions, TTL, checksums and the scapy cases.
excp         Token buckets, record FIFO room, both ports in one cycle, bursts,
             refill and reset.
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
================================  ===========================================

The relocation property (an installed key is never dropped from lookup
while the cuckoo engine moves it) is checked by concurrent assertions in
the engine and by the relocate_hit test, not by a proof.

5. Mutants
==========

dv/mutants.tsv lists 30 deliberate test bugs, each a one-line fault drawn by
scripts/mutants.py with shuf on a fixed random source from the lines of the
units where an operator of its fixed list applies. A line that names a
valid, ready, state, count or similar signal counts as control logic, and
each unit's draw takes half of its rows from such lines. Each fault is
applied to a copy of the tree and run against the tests named in its row.
A build error or a wall-clock time-out is not a kill, and a kill counts
only when the same tests passed on the unchanged tree in the preceding
``make test``. dv/mutants_waived.txt
holds the accepted survivors with their reasons.

6. Coverage
===========

``make coverage`` builds every testbench with line and branch coverage and
merges the results. The target is 90% of the RTL's lines and branches, each
exclusion listed with its reason in dv/coverage_exclusions.txt. The cover
properties in the RTL (``INV_COVER``) are the test plan's cover points:
a discarded key and a bypassed key at the key arbiter, a result backlog and
a stale result discard at the editor.
