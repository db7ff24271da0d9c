============
Verification
============

1. Approach
===========

The block has one transaction-level reference model, the SystemVerilog
package ``inv_model_pkg`` in dv/model. It and the top-level tests are
written from the interface specification, and the top-level tests drive and
check the top's ports. The exceptions are the wrap tests, which preload
counters, idle counts, DB_REFUSED and EVT_DROPS by hierarchical name, and
fce_lookup/spec_age_collision, which reads age entries by hierarchical name
to count its collisions (known issues, section 4). The
hardest units (the exact path with its cuckoo engine, the ternary path,
the lookup core, the statistics lanes, control, the editor and the
exception merge) have testbenches of their own with models written from the
unit contracts. Expected values always come from a model or from an
independent implementation (scapy for the rewrites), never from the design.
The model and the top-level testbenches take the types and widths of the
ports from the RTL package, and every limit that the specification gives
(the frame lengths of 60 and 9,216 bytes, the result delay of 21 cycles of
the lookup variant, 4 ways a bucket and 8 stash entries) from their own
constants, so a changed design constant fails the tests.

Both top-level testbenches log every rule hit with the cycle its key
entered and the cycle by which it had surely left the block, and check
every STATS_READ result against the read window of the specification once
all hits up to its completion are known. The count that a read returns plus
the counts taken by earlier reads with clear must lie between the certain
hits that left at least the counting lag of the specification before its
doorbell response and the possible hits that entered before its completion
was read, and must not fall from one read to the next. A rule without hits
inside the window is therefore checked exactly.

In the nic a hit leaves the block with its frame completion, which the
testbench places in the cycle that the specification gives from the cycles
of the frame's first and last rx beats. Every read is checked. A test that
ends with frames or keys still unmatched settles them first, and a read
still unchecked at the end fails the test.

The host bus model checks every completion it reads against the
specification: no reserved bit of CPL_HEAD set, the tag and opcode of its
command in doorbell order, a status the model allows, and zero in both data
words for every completion but a STATS_READ with status OK. A read of
CPL_HEAD while the queue is empty must return zero. After each pop, the
first poll that finds the queue empty also reads the four completion data
registers and then CPL_HEAD again. When CPL_HEAD still reads empty, the
queue was empty during the data reads, because only the poller pops, and
all four must read zero. Each test prints how often this check applied and
how often it followed a completion with data. The smoke tests of both tops
fail when it never followed one. They also read the three write-only
registers (zero), pop both queues while empty (STATUS levels and CPL_HEAD
stay zero, and the commands that follow complete in order) and read
EVT_HEAD, EVT_RULE and EVT_INFO of the empty event queue (zero). The lookup
smoke test repeats the event read after its expiry events have been popped.

The ``register_map`` test of each top checks the access rules of the
register map at the AXI4-Lite port. The host bus model holds the offset,
access type and field bits of every register, taken from the register
summary and field tables of the specification. AGE_TICK, DB_REFUSED and
EVT_DROPS have no field table there and are taken as 32-bit values. After
reset every offset of the 12-bit address space is read twice, once aligned
with every strobe set and the protection bits 0, and once with random
address bits 1:0 and protection bits. A mapped offset must return its
reset value with OKAY and an unmapped offset 0 with SLVERR. Each read-write
register, the staging registers included, is then written with six
patterns and read back, all but the first write and read with random
address bits 1:0, strobes and protection bits. It must hold exactly its
field bits, and after each register every mapped register is read and
compared. A doorbell of opcode 15, rung and popped with random attributes,
must complete BAD_ARG and leave the staging registers as written.

The test then installs rules, moves the counters with traffic, leaves one
expiry event and a STATS_READ completion with data at the heads of their
queues, and fills the command FIFO until a doorbell is refused. In that
state every offset is read again, every read-only register is written with
the complement of its value and with all ones, and every unmapped offset is
written. Writes to read-only registers must answer OKAY, writes to unmapped
offsets SLVERR, and every mapped register must keep its value. Reserved bits
must read 0 in every register read. ERROR must stay set after a write of 0
and after a write of ones in every other bit, and must clear when a 1 is
written without strobes. A write to EVT_POP without strobes must pop the
event.

The register header for host software (sw/inv_fce_regs.h) is checked
against the specification by ``make regs``, which CI runs. A C program
(dv/sw/check_regs.c) is compiled against the header with ``-std=c99 -Wall
-Wextra -Werror`` and prints the value of every macro, with the computed
offsets expanded for every staging word, port and counter. dv/check_regs.py
reads the register summary, the field tables of the register map, the key,
action and exception record layouts and the opcode table of the
specification, and compares the printed values with them. Every register
must have its offset, and every numeric reset value, field position and
code that the header gives must match. A header macro that the
specification does not give, other than the few exceptions listed with
their reasons in the script, and a table line that the script cannot parse
both fail the check.

Both top-level testbenches watch every reset at the clock edges, from the
second edge of the run. While ``rst_ni`` is low and in the two cycles after
its release that the reset
synchronizer takes, no AXI4-Lite ready, ``bvalid`` or ``rvalid`` may be
high, nor ``key_ready_o`` and ``res_valid_o`` of the lookup variant or tx
and exc ``tvalid`` of the nic, and ``irq_o`` must be low once reset has
been held for two cycles. The ``reset_mid_traffic`` test of each top
releases reset at a planned cycle and offers stimulus in exactly the first
cycle after it, which the testbench confirms at the pins: in the nic a frame
on each rx port and a register write, beside a register read offered during
reset, and in the lookup variant a key, a register read and a register
write. Each access must complete with OKAY, the read must return the reset
value, and the key must be accepted only after the sweep and within one
reservation period of the STATUS read that first shows ready. Before the
reset, registers are moved away from their reset values, completions are
left unread until a doorbell is refused, so commands are still queued,
frames or keys are in flight, and in the lookup variant expiry events wait
in their queue. After the reset every mapped register must read its reset
value, CONFIG its build parameters and STATUS zero but for ready, which the
sweep may already have set. The lookup's key counters are checked against
the model at the next settle instead, because the key offered in the first
cycle may be counted by then. Rules installed or queued before the reset
must miss, an exact rule inserted before any PROFILE_SET must take every
key or frame, because every profile is all zero, and new rules must be
classified as the model says.

The ``reset_doorbell`` test of each top resets the block in mid-traffic
with commands queued behind a full completion queue and rings a doorbell in
the first cycle after the release. The staging registers then hold their
reset value, so the command is a NOP with tag 0. A second doorbell, of
opcode 9 with a random tag, is rung during the sweep. While STATUS.ready
reads 0, CPL_HEAD must read 0 and STATUS must show cmd_busy alone. Both
commands must then complete BAD_ARG in doorbell order with zero data,
``irq_o`` (cpl cause enabled) must rise only after the last STATUS read that
showed the sweep running, and no command queued before the reset may post a
completion.

Every testbench is module based, with tasks and bus-functional models for
AXI4-Stream (sources with line-rate pacing and bursts, sinks with random
backpressure on fixed seeds), AXI4-Lite and the lookup key port. All run in
Verilator with assertions on, from random initial state
(``+verilator+rand+reset+2``), under a cycle watchdog. A test passes only
when it prints ``TEST PASSED checks=N`` with N above zero and no error.
The top-level testbenches and the unit testbenches of the exact path,
ternary path, parser, key arbiter, editor and exception merge take
``+seed=N``, which moves all their random streams to another fixed seed.
The other unit testbenches draw their stimulus from
``+verilator+seed+N``.

A tests.txt line may rerun a test under its own label on another seed, so
that a seed that once exposed a fault keeps running. Three top-level tests
have such lines for testbench faults that a soak on new seeds found. In
``fce_nic/command_errors_seed1002`` and ``command_errors_seed1003`` the
bank 1 probe rule shared its masked key with another flow of the test. In
``fce_lookup/spec_register_order_seed1002`` and
``spec_register_order_seed1005`` two write order rules shared a masked key
or one took the keys of another. In
``fce_lookup/spec_counter_wrap_seed1047`` every key of the port counter
step hit a rule, so MISSES could not wrap. Each of these tests now draws
its flows or keys again until the model shows that its expected counts
hold, and logs the number of rejected draws. The other seed lines run the
smoke test of each top from further random start states (``smoke_seed2``,
``_seed3``, ``_seed5`` and ``_seed7``) and two lookup tests on further
stimulus seeds (``lane_toggle_seed12`` and ``counters_directed_seed17``).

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
maximum points in ``make regress``, and a line that reruns a test on
another seed (section 1) runs at one point. The unit tests of bucket and
stash crowding, FULL, kick paths, table fill, ternary tie order and the
aging pass run at all three as well. The ternary argument checks
(tcam_path/errors) run at the default and maximum points, and their slot
range part at the default point only, because at the maximum point no
slot field can exceed TCAM_ENTRIES. The aging initialization sweep
(age/init_sweep) runs at the default and maximum points and at the age
testbench's own size of 16 rule IDs, and the tie order of inv_lookup
(lookup/tie_order) at the minimum and maximum points.
``make test``, which CI runs, takes every test at the minimum and default
points. At the maximum point it runs four top-level tests (fce_nic
line_rate, miss_cfg_flight and graph_no_ip, and fce_lookup
worked_example), so that 8 banks of 16K entries, 2,048 ternary entries
and rule ID bit 17 are built and run in every landing, and at 4-bit
slices the tests of what that build alone has. dv/regress.txt lists the tests that only
``make regress`` runs. The tests that run with shorter stimulus or fewer
checks at the maximum point are listed in section 3 of the known issues.
The nic tests hand out rule IDs and ternary slots from the top of their
ranges downward, so the upper bits of both are exercised at every point.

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
             cycles, printed, and frames hitting a rule in every exact bank
             and in the ternary table), accounting after every test, drops by reason,
             parsing corner cases, every rewrite, exception records, late
             bursts, jumbo and oversize frames, VLAN push bursts, hitless
             updates, ternary retire, rule ID reuse, statistics under load,
             reset in mid-traffic with frames, a register write or a
             doorbell in the first cycle after it, the access rules of every
             register offset, one rule hit on every cycle, and a delete
             with hits in flight. Paced rx beats within the timing rules of
             the specification with L4 ports in the second beat (latency
             exactly 48 cycles), one-beat frames on every cycle of both ports
             with stalled sinks, STATS_READ and aging, TOKEN_CFG refill on a
             repeated value, and the aging pass, STATS_READ latency and
             expiry windows under line rate. A bank filled to its first
             FULL takes one insert every 500 cycles under line rate, each of
             a new key with the hash of a refused one: every insert must
             complete FULL within the insert bound, no doorbell may be
             refused, at most two commands may be outstanding, and every
             installed key must still hit and count (worst and mean FULL
             latency printed). STATS_READ doorbell responses are placed
             exactly at the counting lag after the completion of a lone
             cut-through or store-and-forward frame (beats back to back,
             paced, and just past the cut-through span) of a forwarding,
             dropping or TO_HOST rule, and reads run back to back with long
             frames on both ports. The earliest store-and-forward frame is
             among them: its last beat comes 30 cycles after the first, and
             its key is as late as line rate allows (L4 ports in the second
             beat, which comes 3 cycles after the first, and a frame of the
             same shape starting on the other port in the same cycle).
             Refused commands of every status leave tables, actions,
             counters and profiles as they were, and a modify keeps the
             counters. Inserts refused with EXISTS and with FULL (a new
             flow of the hash of sixteen flows that fill both buckets and
             the stash) carry idle timeouts while aging passes run back to
             back, and arm no timer, change no timeout and keep the
             actions and counters of the rules they name. Equal priorities
             resolve in the tie order and priorities compare unsigned. An
             event queue overflow counts EVT_DROPS, sets
             ERROR.evt_overflow and re-offers the refused events at the
             next pass, TCAM_MODIFY and EXACT_MODIFY re-arm a reported
             rule and set its timeout, and a deleted rule raises no event.
             Malformed frames take only their MAC and VLAN edits. On the
             512-bit key, records raised by both ports in one cycle arrive
             whole with the model's key and metadata beats and in frame
             order (wide_records), IPv4 frames meet profiles of prefix 0 and
             96 + n bits and ternary rules on all 512 bits
             (wide_prefixes_nic), and an IPv4 rule and an IPv6 rule of the
             same leading bits take only their own family
             (family_split_nic). One-beat frames on every cycle of port 1,
             24 or 60 of them, are dropped by a DROP action, expire a TTL
             of 1, go to the host as tunnel edits or are forwarded, and a
             miss of 60, 2,240, 2,241 or 3,000 bytes follows right behind
             them, the burst starting on an even and on an odd cycle. A
             late frame counts in DROP_LATE alone, with no record, rule
             count or tx frame, every port counter grows by exactly what
             the model gives the classified frames, at least one
             store-and-forward and one cut-through frame of each case is
             late, and the same frames within line rate are all classified
             (late_store_forward).
fce_lookup   The lookup variant: the worked example of the FlowCache thesis
             (section 2.3, Tables 2 and 3), the update reservation, lane
             toggling, table fill to 90% occupancy per bank, random traffic
             and commands. Exact rule counters under six key patterns, the
             reserved action kind, event-queue overflow and the interrupt,
             two keys in three at RESERVE = 3 with STATS_READ and aging, the
             statistics credit bound, inserts at 85% fill under keys against
             the insert bound and backlog of the specification (mean and
             worst printed), the full-bank insert stream of fce_nic under
             two keys in three cycles, the aging pass and STATS_READ
             latency against their bounds, reset in mid-traffic with a
             key, a register read, a register write or a doorbell in the
             first cycle after it, and the access rules of every register
             offset. Priority ties across banks and slots, every argument
             check on state that a truncated check would change, removals
             under keys with the counters read right behind them and the
             rule ID reused at once, and aging with timeouts above 1, hits,
             modifies, deletes and retires. Inserts refused with EXISTS and
             with FULL carry idle timeouts while passes run back to back:
             no refused rule ID expires, and the rules they name keep their
             timeouts, priorities, actions and counters. A write of 0 to
             AGE_TICK inside a pass lets that pass end and starts no other.
             On the 512-bit key: keys with IPv6 and IPv4-mapped addresses
             offered on every cycle under the default reservation with
             rules in every bank and the ternary table and inserts,
             deletes and modifies under them (wide_line_rate), prefixes of
             0, 1, 64, 96, 127 and 128 bits and a ternary mask of all 512
             bits (wide_prefixes), IPv4 and IPv6 rules of the same leading
             bits (family_split), fill to the first FULL with random
             512-bit keys and a full stash with a failing kick chain
             (wide_fill), and ternary writes under full key load, each
             within 1,024 cycles (wide_tcam_update).
lookup       inv_lookup with both match paths: worked example, tie order,
             modify under hits (old or new rule, never a mix), drain before
             a delete completes, random mixed commands, reset mid-command.
             FULL from a bucket pair and stash filled with keys of one hash,
             and from a bank filled with random keys, with every rule still
             hitting and later commands completing.
exact_path   Cuckoo banks and engine: random commands under a key every
             cycle, EXISTS and FULL leaving the tables unchanged, a full stash
             with a failing kick chain, table fill, a key hit on every cycle
             while it is relocated, kick churn, reset mid-command, insert
             times at 85% fill and FULL times of a full bank (section 3.1).
             In every test the full flag of every bucket is compared with
             the table in every cycle (section 4.2), and every insert that
             completes OK after a kick search is held to the insert bound.
             Profiles of prefix 0, 1, 64, 96, 127 and 128 bits on both
             addresses (prefix_lengths).
tcam_path    Ternary unit: random rules and keys, BUSY on a valid slot, a
             column update under load within 1,024 cycles, also with keys
             that leave one half of every slice only the idle cycle or keep
             both halves busy, atomic write with retire, tie order, reset.
             Masks of all 512 bits, of only the top or the bottom slice,
             and an IPv4-mapped prefix against an IPv6 one (wide_masks).
stats        Counter lanes: back-to-back hits on one rule, random mixed
             operations, lane toggling, line rate with host reads, carries,
             reset, and the proof harness's assertions. Side-operation bounds
             under the worst frame load and frame-FIFO room at the highest
             frame rates.
age          Aging sweep, expiry, event backpressure, command and scan races,
             two updates of one rule in consecutive read slots, tick skipping,
             idle saturation, reset, and the pass time with the counter unit
             under the worst frame load.
ctrl         Register reset values, staging and doorbell, FIFO full, in-order
             completions, queue heads, interrupt level and the clear race,
             counters, rule-op join, reset mid-operation.
ingress      Parser and drop rules for every header case, runt and oversize
             limits, MAC errors, not-ready, reset in mid-frame, back-to-back
             frames and random traffic, on the reset graph and on the IPv6
             and VXLAN graph loaded into the graph inputs: IPv6 and VXLAN
             frames, the eight-step frame, parse limits, paced beats, graph
             copies taken per frame, and the key exactly 12 cycles after the
             first beat.
parse_graph  The graph store against a register image typed from the
             specification: reset values, read back, the folded next-state
             entries after writes in either order, commits with a port busy,
             SLVERR while pending, done and its clear, reset in mid-commit
             and the cycle of the copy switch.
parse_model  The reference model's parser and editor alone: every case of
             dv/tests/cases/parse_keys.txt against the key fields of scapy's
             own dissection, the reset graph against the release 1.0 rules
             written out separately (20,000 random frames a seed), the
             outcomes of dv/tests/cases/nic_rewrite.txt and the graph
             register writes.
key_arb      Line-rate arbitration with no discarded key, paced beats, key
             shedding, and a cycle-exact model under overload.
edit         Delay line, cut-through and store-and-forward, late and stale
             results, output FIFO admission, jumbo frames, miss policy,
             actions, TTL, checksums, the scapy cases, paced beats, the
             cut-through window and sustained frame-operation backpressure.
             The scapy test compares every delivered frame byte for byte
             with the frame that scapy expects, and ``make rewrite``, which
             CI runs after the tests, has tshark verify the IPv4, TCP and
             UDP checksums of the frames that it delivered.
excp         Token buckets, record FIFO room, both ports in one cycle, bursts,
             refill, a record in the cycle of a TOKEN_CFG write, and reset.
             Records of full 512-bit keys from both ports in the same
             cycles (wide_pairs), and no refusal for room at token periods
             of 8 to 14 cycles with the room reached (period8).
parse_step   The parse step of the programmable parser against a reference
             written from its contract: random graphs and windows, first
             match, no match, the length rules, a header at and past the
             frame end and the window, and a step that waits for its beat.
ram, fifo    RAM and FIFO wrappers: random traffic against a model, full and
             empty, simultaneous read and write, reset mid-operation. The
             ``_asap7`` folders repeat them on the macro tiles.
===========  ==================================================================

3.1 Exact insert timing
-----------------------

Two exact_path tests time EXACT_INSERT from the cycle its command is
presented to the engine to its completion. ``insert_load`` fills every bank
to 85% with random keys and then times 400 inserts, each followed by an
untimed delete that keeps the load, under keys on two cycles of three
(``insert_load_random`` offers a key on 66% of the cycles at random).
``full_time`` fills bank 0 with random keys to its first FULL and then
inserts random keys until it has 200 FULL results under keys on two cycles
of three and 200 more under random keys. Inserts that still find room stay
in the bank. The test fails when any FULL takes more than 500 cycles, or
when 800 inserts of one pattern find room before it has its 200 FULL
results. The figures below were measured by ``make test``, the
maximum-point ``insert_load`` figure before that test moved to ``make
regress``, on the RTL before the shared bucket functions of the cuckoo
package.

=========================================  ===============  ===============  ===============
Figure (cycles, mean and worst)            min              default          max
=========================================  ===============  ===============  ===============
FULL, keys on two cycles of three          276.0 and 277    276.6 and 280    277.2 and 280
FULL, random keys                          274.0 and 344    273.7 and 339    274.5 and 344
OK insert at 85% fill (``insert_load``)    28.2 and 59      28.8 and 62      28.7 and 66
=========================================  ===============  ===============  ===============

A FULL reads every pair of levels 1 to 3 of both trees that is not skipped,
at most 84, and the keys on two cycles of three leave one free slot in
three cycles, so the time is set by those reads. Under random keys a FULL
is slower when long runs of keys leave no free slot.

Every exact_path test also times each EXACT_INSERT that completes OK after
a kick search, in the same way, and fails when one takes more than 500
cycles. Such an insert either moves up to four entries along the path
that the search found or, when the search finds none, takes a free stash
entry. Each test prints the worst of these times and the number of such
inserts by the moves of their path, for the whole test and, in
``insert_load`` and ``full_time``, for each phase. ``insert_load`` runs
under keys on two cycles of three throughout. The fill of ``full_time``
runs under random keys on 33% of the cycles, and its full bank under both
patterns. The counts and worst times (in cycles) of those two tests are
given below, measured by the tests of ``make test`` and, for
``insert_load`` at the maximum point, of ``make regress``, on the release
1.0 RTL and on the testbench before its two kick-search watchers were
merged into one.

===================================================  ================  ==================  ====================
Figure                                               min               default             max
===================================================  ================  ==================  ====================
``full_time``, paths of 1, 2, 3 and 4 moves          88, 27, 7, 6      709, 192, 73, 51    1,417, 397, 169, 76
``full_time``, stash after a failed search           8                 8                   8
``full_time``, worst, keys on two cycles of three    311               326                 326
``full_time``, worst, random keys                    197               197                 335
``insert_load``, paths of 1, 2, 3 and 4 moves        330, 43, 20, 9    2,976, 823, 315,    10,895, 3,315,
                                                                       110                 1,212, 453
``insert_load``, stash after a failed search         16                32                  64
``insert_load``, worst                               288               330                 330
===================================================  ================  ==================  ====================

Under keys on two cycles of three the worst OK time lies up to 50 cycles
above the worst FULL, because the moves of a path follow its search. Over
every exact_path test the worst OK time after a kick search is 374 cycles,
in ``insert_load_random`` at the minimum point. These figures were taken with the
256-bit key of release 1.0. With the 512-bit key the exact_path tests of
``make test`` give a worst OK time after a kick search of 330 cycles and a
worst FULL of 356 cycles, and the first FULL comes at 97.3% to 99.3%
occupancy.

3.2 Specification trace, nic variant
------------------------------------

The table below traces each normative statement of the interface
specification that applies to ``inv_fce_nic`` (a number, a rule, an
ordering, a register effect or an error response) to the section of the
specification that makes it and to the fce_nic tests whose checks fail when
the statement is broken. A test that only exercises a feature is not named,
and neither are the unit testbenches, except that the insert bound of
section 9.4 also names the exact_path tests that time every insert at the
engine (section 3.1). A statement that no fce_nic test
checks is marked unchecked, and a statement checked in part names the part
left unchecked. "Every test" stands for the checks that each test makes
when it settles: every frame against the model, byte for byte with its
tdest and tuser, every exception record, the port counters and their
identities, every STATS_READ against its window and every completion
against its command.

.. list-table:: Specification trace, nic variant
   :header-rows: 1
   :widths: 6 52 10 32

   * - No.
     - Statement
     - Section
     - Tests
   * - 1
     - Rule IDs run from 0 to RULE_IDS - 1, with RULE_IDS = NUM_BANKS x
       BANK_ENTRIES + TCAM_ENTRIES
     - 1.2
     - line_rate, stats_under_load, command_errors
   * - 2
     - TCAM_SLICE_BITS is not visible at the ports
     - 1.2
     - tcam_retire_hitless (slice4 against the same model)
   * - 3
     - The reset is released through a two-stage synchronizer, so no port
       answers in the two cycles after rst_ni rises
     - 1.3
     - every test (reset window monitor), reset_mid_traffic, reset_doorbell
   * - 4
     - tx tuser is {hit, rule ID}, {0, 0} on a miss
     - 2.1, 2.3
     - every test (scoreboard), tie_order
   * - 5
     - tx tdest is the output queue of the action or of the miss policy
     - 2.3
     - every test (scoreboard), tie_order
   * - 6
     - The AXI4-Lite slave has a 12-bit address and 32-bit data
     - 2.1
     - register_map
   * - 7
     - Stream bytes are in wire order from tdata[7:0] of the first beat,
       without FCS
     - 2.3
     - every test (byte compare against the model)
   * - 8
     - tkeep on tx and exc is contiguous from bit 0, all ones but on the last
       beat
     - 2.3
     - every test (sink bus model)
   * - 9
     - A tx or exc beat is held unchanged until it is accepted
     - 2.3
     - drops, overload (sink backpressure)
   * - 10
     - tdest and tuser are constant over the beats of a frame
     - 2.3
     - every test (sink bus model)
   * - 11
     - Input within line rate may be paced as rules 1 and 2 allow, with idle
       cycles inside frames
     - 2.3
     - line_rate_paced, accounting_paced, rewrite_paced
   * - 12
     - Input beyond line rate is legal and has the outcome of section 6
     - 2.3
     - late_burst, overload, rule_hit_every_cycle, late_store_forward
   * - 13
     - The 512-bit key holds its fields at the bit positions of the key
       layout
     - 3.1
     - parse_directed (record keys and full-key ternary rules), wide_records
       (key beat of every record against the model's key)
   * - 14
     - Profile field-enable bit n enables field n, bit 12 all eight flags
     - 3.1, 4.1
     - spec_profile_hash (a profile enabling field 1, 5, 9 or 12 alone holds
       one rule given with random disabled fields. Frames that change only that
       field miss, each of the parsed flags alone for field 12, while frames
       that change any other field, every other field at once or only the ECN
       bits hit), and every test with the standard profiles for fields 0, 2 to
       4, 6 to 8, 10 and 11
   * - 15
     - Up to two VLAN tags (0x8100 or 0x88A8) are parsed, the outer tag gives
       vlan_id and vlan_pcp, the second TCI is ignored
     - 3.2
     - parse_directed, rewrite
   * - 16
     - A third tag leaves eth_type at the TPID and the frame is not IPv4
     - 3.2
     - parse_directed
   * - 17
     - An IPv4 header is valid for version 4, IHL of at least 5 and o + 4 x
       IHL <= L, and gives ip_tos, ip_proto, ip_src, ip_dst and ip_fragment
     - 3.2
     - parse_directed
   * - 18
     - Options are skipped by the IHL, so L4 ports may lie in the second beat
       (up to byte 101)
     - 3.2
     - parse_directed, line_rate_paced
   * - 19
     - TCP, UDP and ICMP give l4_src and l4_dst when the frame holds the
       fixed L4 header, other protocols give zero
     - 3.2
     - parse_directed
   * - 20
     - A non-first fragment has zero L4 ports and reads nothing past the IPv4
       header
     - 3.2
     - parse_directed, rewrite
   * - 21
     - header_malformed is set and the named fields zeroed for an invalid
       IPv4 header or a cut L4 header
     - 3.2
     - parse_directed, malformed_edits
   * - 22
     - Frames other than IPv4 have every IPv4 and L4 field, ip_fragment and
       header_malformed at zero
     - 3.2
     - parse_directed, graph_no_ip (a custom graph that goes from the
       EtherType straight to TCP or ICMP, plain, tagged and under VXLAN over
       IPv4 and IPv6, with the record keys and rule hits compared)
   * - 23
     - in_port is the receive port
     - 3.2
     - parse_directed, tie_order (bank 1 profile)
   * - 24
     - Bank b matches key K when an entry holds K & mask_b, with ip_src and
       ip_dst cut to their prefixes
     - 4.1
     - every test with the standard profiles, command_errors (bank 1 with a
       /24 prefix)
   * - 25
     - After reset every profile is all zero, so every key masks to zero
     - 4.1
     - reset_mid_traffic
   * - 26
     - A bank holds each masked key at most once (EXISTS)
     - 4.1, 9.2
     - hitless_update, command_errors
   * - 27
     - Keys may be given unmasked in commands and the bank masks them
     - 4.1
     - every test that inserts exact rules
   * - 28
     - The bucket pair of a masked key follows CRC-32C with the bank seed
     - 4.1
     - spec_profile_hash (CRC-32C of the testbench checked against the check
       value. Sixteen masked keys of one bucket pair by that hash fill both buckets
       and the stash, the 17th and a later key of the pair complete FULL, keys
       one row bit away complete OK, at seeds 0x12345678, 0, 0xFFFFFFFF and a
       random one), full_insert. The seed is not visible at the ports: CRC-32C
       is linear in seed and key together, so two keys share a bucket under one
       seed exactly when they share it under every seed
   * - 29
     - Each bank reaches at least 90% occupancy before its first FULL
     - 4.1
     - full_insert in part (bank 0, filled with random flows, where the
       model allows FULL from 90%). No fce_nic test fills another bank to
       its first FULL
   * - 30
     - A valid ternary slot matches when ((K xor value) & mask) == 0, an
       invalid slot never matches
     - 4.2
     - line_rate, tcam_retire_hitless, rewrite
   * - 31
     - The matching rule of highest unsigned 16-bit priority wins
     - 4.3
     - line_rate, hitless_update, tie_order (0x8000 over 0x7FFF)
   * - 32
     - Ties go to the lower bank, then any bank over the ternary table, then
       the lower slot
     - 4.3
     - tie_order
   * - 33
     - A miss has rule ID 0 and an all-zero action
     - 4.3
     - smoke, accounting
   * - 34
     - The action is stored per rule ID and follows an entry that the exact
       engine moves
     - 4.3
     - hitless_update in part (inserts under traffic into bank 0 filled to
       80% at the minimum point and 40% at the default point, every frame
       equal to the model's). The test does not count the inserts that
       move an entry, which exact_path/relocate_hit checks in the unit
   * - 35
     - The action word layout, bit 0 being bit 0 of CMD_ACT0
     - 5.1
     - rewrite
   * - 36
     - A command that writes an action of kind 3 completes BAD_ARG and
       changes nothing
     - 5.1, 9.2
     - command_errors
   * - 37
     - A DROP hit is dropped and counted in DROP_ACTION
     - 5.2
     - accounting, stats_edge
   * - 38
     - dec_ttl on an IPv4 frame without header_malformed and TTL 0 or 1 drops
       it, counts DROP_TTL and offers a TTL record
     - 5.2
     - accounting, rewrite, malformed_edits
   * - 39
     - A FORWARD hit is delivered edited to its queue
     - 5.2
     - every test
   * - 40
     - A TO_HOST hit offers a TO_HOST record and is also delivered
     - 5.2
     - accounting, rewrite, stats_edge, malformed_edits
   * - 41
     - VLAN SET, PUSH and POP as specified, no effect of SET or POP on an
       untagged frame, no padding after POP
     - 5.3
     - rewrite, rewrite_paced, push_burst, malformed_edits
   * - 42
     - MAC, IPv4 and L4 port rewrites at the offsets of the received frame,
       field rewrites before the VLAN operation
     - 5.3
     - rewrite, rewrite_paced, line_rate
   * - 43
     - IPv4 edits only on IPv4 without header_malformed, L4 edits only on TCP
       or UDP with fragment offset zero
     - 5.3
     - rewrite (fragments, ICMP, ARP), malformed_edits
   * - 44
     - A frame with header_malformed receives only its MAC and VLAN edits
     - 5.3
     - malformed_edits
   * - 45
     - Checksums are updated incrementally and equal a full recomputation
       when the received one was correct
     - 5.4
     - rewrite, rewrite_paced (recomputed from scratch on tx)
   * - 46
     - A received UDP checksum of 0 stays 0
     - 5.4
     - rewrite
   * - 47
     - A computed UDP checksum of 0x0000 is sent as 0xFFFF
     - 5.4
     - spec_checksums (a UDP port rewrite solved so that the incremental update
       gives 0x0000, alone and after address, TTL and push edits, leaves as
       0xFFFF, and a TCP case solved the same way leaves as 0x0000)
   * - 48
     - An incorrect received checksum stays incorrect by the same amount
     - 5.4
     - spec_checksums (IPv4 header, TCP and UDP checksums wrong by random
       amounts under VLAN set, push and pop, MAC, IPv4 source and destination,
       DSCP, L4 ports, TTL and all of them together, each error recomputed on
       rx and on tx and compared)
   * - 49
     - ICMP checksums are never changed
     - 5.4
     - rewrite
   * - 50
     - Runt, MAC error, oversize and not-ready frames are dropped whole and
       counted once, by the first reason in order
     - 6.1
     - drops, oversize, accounting, reset_mid_traffic
   * - 51
     - Frames of exactly 60 and 9,216 bytes are classified
     - 6.1
     - line_rate, jumbo, oversize
   * - 52
     - An oversize frame is dropped at the beat that passes 9,216 bytes and
       the rest discarded up to tlast
     - 6.1
     - oversize
   * - 53
     - A dropped frame never appears on tx or in a record
     - 6.1
     - every test (scoreboard), drops
   * - 54
     - After reset each port discards up to its first tlast without counting
       it
     - 6.1
     - every test (resynchronization frame), reset_mid_traffic
   * - 55
     - A cut-through frame that finds its output FIFO empty and no earlier
       frame in its editor input FIFO leaves PASS_LATENCY = 48 cycles after
       it came in, back to back or paced
     - 6.2
     - line_rate, line_rate_paced, push_burst, accounting_paced,
       rewrite_paced, full_insert
   * - 56
     - Frames whose last beat comes at most W_CT = 34 cycles after the first
       are cut through, longer ones stored and forwarded
     - 6.2
     - spec_output_fifo (frames whose last beat comes 30, 31, 45, 60, 100 or
       200 cycles after the first, and back-to-back frames of 40 beats and
       9,216 bytes, never leave before max(t + 43, l + 1), their copies with a
       MAC error never leave, and a frame spanning exactly 29 cycles leaves at
       PASS_LATENCY), stats_edge, line_rate_paced. The specification gives no
       store-and-forward latency beyond the hold until the last beat
   * - 57
     - With input within line rate and ready sinks no frame is late or
       output-full
     - 6.2
     - line_rate, line_rate_paced, accounting_paced
   * - 58
     - The output FIFO admits a frame only with room for ceil(L / 64) beats
       (plus one for a push), 145 for store-and-forward, else DROP_OUT_FULL
     - 6.3
     - spec_output_fifo (sink held off and the FIFO filled to a random room of
       r beats on each port: a frame of r + 1 beats is dropped, one of r beats
       admitted and a one-beat frame after it dropped. A 60-byte push is
       dropped with 1 beat of room and admitted with 2, a store-and-forward
       frame is dropped with 144 beats of room and admitted with 145, and
       DROP_OUT_FULL is compared exactly), drops
   * - 59
     - Back-to-back 9,216-byte frames pass without drop while the sink is
       ready
     - 6.3
     - jumbo
   * - 60
     - A late frame is dropped whole and counted in DROP_LATE, with no
       completion, rule count or record
     - 6.4
     - late_burst, overload, rule_hit_every_cycle, late_store_forward (a
       store-and-forward or cut-through miss late behind hits of a DROP,
       TTL, tunnel edit or forwarding rule adds to DROP_LATE alone, with
       every port counter, the records, the tx frames and the rule
       counters read by STATS_READ compared exactly)
   * - 61
     - Results and frames are matched by sequence number, so a late frame
       never shifts later results
     - 6.4
     - late_burst, overload
   * - 62
     - Under any rx input every frame is classified or dropped whole and no
       queue overflows
     - 6.4
     - overload, late_burst, late_store_forward
   * - 63
     - With 8 discard operations waiting, later frames are late and not
       looked up
     - 6.4
     - spec_output_fifo (a 60-byte hit on every cycle of port 0 for 4,000
       cycles, an EXACT_INSERT completing while the overload runs, and frames
       within line rate 500 cycles later never late), overload, late_burst, and
       in the edit unit edit/fop_overload and its seed2 twin, which hold the
       frame-op input full and check in every cycle from the unit's ports that
       shed_o is high from 12 discard operations owed (8 waiting and 4 in the
       frame-op queue), low below 8, and that no frame due at 12 or more is
       classified. The count is visible at no port of the block
   * - 64
     - A miss offers a MISS record and follows the port's miss policy,
       independent of the record
     - 6.5
     - accounting, parse_directed, miss_cfg_flight (MISS_CFG rewritten every
       12 to 71 cycles under traffic of 75% misses, each miss held to the
       value before the write's accept, after its response, or either
       between, and some misses on each port see a change)
   * - 65
     - A classified frame completes in cycle max(t + 38, l + 4)
     - 6.6
     - stats_edge
   * - 66
     - The completion counts HITS or MISSES and adds a packet and the
       received length to the rule, also for frames dropped later
     - 6.6
     - accounting, stats_edge, rule_hit_every_cycle
   * - 67
     - FRAMES_IN = HITS + MISSES + ingress drops + DROP_LATE per port
     - 6.6
     - every test (settle), late_store_forward (also over each burst)
   * - 68
     - frames on tx = HITS + MISSES - DROP_ACTION - DROP_TTL - EDIT_HOST -
       DROP_MISS - DROP_OUT_FULL
     - 6.6
     - every test (settle), late_store_forward (also over each burst)
   * - 69
     - EXC_SENT + EXC_REFUSED = MISSES + DROP_TTL + EDIT_HOST + TO_HOST hits
       that are not counted in DROP_TTL or EDIT_HOST
     - 6.6
     - every test (settle), late_store_forward (exactly, over each burst)
   * - 70
     - BYTES_IN adds each frame's length, at most 9,280
     - 6.6
     - oversize, jumbo
   * - 71
     - A record is a key beat with the 512-bit key, a metadata beat with
       inv_exc_meta_t in tdata[43:0] and zeros above, then min(L, 128)
       frame bytes
     - 7.1
     - parse_directed, accounting, exc_both_ports
   * - 72
     - A frame dropped at ingress, a long one with a MAC error included,
       raises no record
     - 7.1
     - drops
   * - 73
     - Each record needs a token and room in its offer cycle, the bucket
       holds token_burst tokens and gains one every token_period cycles,
       counted from the cycle in which it fell below token_burst
     - 7.2
     - exc_burst, token_refill
   * - 74
     - The bucket is full after reset and after every write of its
       TOKEN_CFGn, the same value included, and the other port's bucket is
       unchanged
     - 7.2
     - exc_burst, token_refill
   * - 75
     - A TOKEN_CFGn write and a record of its port offered in one cycle are
       taken write first
     - 7.2, 10.2
     - spec_tokens (the TOKEN_CFG0 write response placed from 6 cycles before
       to 14 after the record offer, one cycle a step, so that one step puts
       both in one cycle. With one token of an empty bucket of one, the probe
       record takes the refilled token whenever the response is no later than
       the offer, and with one token of two the write comes first at the same
       steps)
   * - 76
     - With a ready sink and token_period of at least 6 no record with a
       token is refused for room
     - 7.2
     - exc_both_ports, parse_directed, rewrite
   * - 77
     - A refused record is counted in EXC_REFUSED and leaves the frame
       unaffected, an accepted one in EXC_SENT
     - 7.2
     - exc_burst, accounting
   * - 78
     - Records of one port leave in frame order, whole records are merged
       round-robin
     - 7.2
     - every test with records (per-port order), exc_both_ports
   * - 79
     - Records offered by both ports in one cycle are both accepted when each
       has a token and room
     - 7.2, 10.2
     - exc_both_ports
   * - 80
     - token_burst 0 refuses every record
     - 8.3
     - exc_burst
   * - 81
     - token_period 0 acts as 1 and token_burst above 8 acts as 8
     - 8.3
     - spec_tokens (burst 1 with token_period 0, 1 and 2 against a miss in
       every cycle gives all 8 records at periods 0 and 1 and at most 5 at
       period 2, and token_burst 5, 8, 9, 12 and 15 against 12 misses gives
       exactly min(burst, 8) records, the first ones)
   * - 82
     - Address bits 1:0, wstrb, awprot and arprot are ignored
     - 8.1
     - register_map
   * - 83
     - A write to a read-only register is ignored and a read of a write-only
       register returns 0, both OKAY
     - 8.1
     - register_map, smoke
   * - 84
     - An unmapped offset gets SLVERR and reads 0
     - 8.1
     - register_map, smoke
   * - 85
     - Reserved bits read 0
     - 8.1
     - register_map
   * - 86
     - Writes take effect in the order of their responses
     - 8.1
     - spec_register_order (CMD_CTRL rewritten right after each doorbell
       response, so that each completion carries the tag and opcode staged
       before its doorbell, and back-to-back writes of IRQ_ENABLE, MISS_CFG and
       TOKEN_CFG1, of which the later holds)
   * - 87
     - Every register has the reset value of the register summary, CONFIG the
       build parameters
     - 8.2, 8.3
     - register_map, smoke, reset_mid_traffic
   * - 88
     - STATUS shows ready, cmd_full, cmd_busy, cpl_level and evt_level
     - 8.3
     - register_map, smoke, reset_doorbell, event_overflow
   * - 89
     - IRQ_STATUS shows the cpl, evt and error causes
     - 8.3
     - register_map, event_overflow
   * - 90
     - ERROR.doorbell_full is set by a refused doorbell
     - 8.3
     - smoke, register_map
   * - 91
     - ERROR.evt_overflow is set by a refused expiry event
     - 8.3
     - event_overflow
   * - 92
     - ERROR bits clear by writing 1
     - 8.3
     - smoke, register_map, event_overflow
   * - 93
     - A new error in the cycle of its clear leaves the bit set
     - 8.3, 10.2
     - spec_error_clear (the ERROR.evt_overflow clear placed one cycle per
       aging pass against a refused event, bisected over 17 steps from a set
       bit: the bit stays set up to a last step and clears after it, and at
       that last step, where the clear and the refusal meet, irq_o does not
       fall)
   * - 94
     - DB_REFUSED counts refused doorbells
     - 8.3
     - smoke, register_map
   * - 95
     - EVT_DROPS counts events refused by a full queue
     - 8.3, 11.2
     - event_overflow
   * - 96
     - DB_REFUSED, EVT_DROPS and the port counters wrap from 0xFFFFFFFF to 0
     - 8.3, 8.6
     - spec_counter_wrap (DB_REFUSED and every port counter but DROP_NOT_READY
       preloaded near 0xFFFFFFFF by hierarchical name in the testbench and
       counted across the wrap by refused doorbells and real frames, under the
       model and the identities), spec_error_clear (EVT_DROPS preloaded the
       same way and wrapped by refused events), spec_reset_sweep
       (DROP_NOT_READY and FRAMES_IN preloaded after a reset)
   * - 97
     - AGE_TICK of 0 stops aging
     - 8.3
     - spec_error_clear (no event for one tick time with AGE_TICK at 0 since
       reset and 17 rules of timeout 1. After AGE_TICK is written 0, at most
       the refusal of the pass whose tick came before the write response and
       none in the two ticks after it)
   * - 98
     - RESERVE has no effect in the nic
     - 8.3
     - spec_register_order (the same commands and frames on one cycle plan at
       RESERVE 3, 0, 1, 2 and 15: every cut-through frame at PASS_LATENCY, and
       outputs, latencies, records and STATS_READ counts identical)
   * - 99
     - MISS_CFG sets the miss queue and policy of each port
     - 8.3
     - accounting, parse_directed, miss_cfg_flight
   * - 100
     - The staging registers keep their values after a doorbell and read back
       as written
     - 8.4
     - register_map
   * - 101
     - The queues hold 16 entries, reading a head never removes it, a pop
       removes the oldest and has no effect on an empty queue
     - 8.5
     - smoke, register_map, event_overflow
   * - 102
     - The head and data registers of an empty queue read 0
     - 8.5
     - smoke (host bus model), register_map
   * - 103
     - CPL_HEAD carries valid, opcode, status and tag, EVT_HEAD valid and
       kind, EVT_INFO 0 for EXPIRY
     - 8.5
     - every test (host bus model), register_map, stats_under_load,
       event_overflow
   * - 104
     - The port counters count as in the counter table and are cleared only
       by reset
     - 8.6
     - every test (settle), reset_mid_traffic, late_store_forward
   * - 105
     - Commands execute in FIFO order and each posts exactly one completion,
       in the same order
     - 9
     - every test (host bus model)
   * - 106
     - A command starts only with room for its completion, so a full
       completion queue delays commands and loses none
     - 9
     - smoke, reset_mid_traffic
   * - 107
     - A doorbell that finds 8 commands waiting gets SLVERR, sets
       ERROR.doorbell_full, increments DB_REFUSED and is not queued
     - 9, 10.2
     - smoke, register_map, reset_mid_traffic
   * - 108
     - The executing command does not count against the 8 entries
     - 9
     - spec_counter_wrap (a TCAM_DELETE held in drain by a frame whose last
       beat waits 1,500 cycles: exactly 9 doorbells accepted, cmd_full raised
       with the ninth, the tenth answered SLVERR while no completion is posted)
   * - 109
     - EXACT_INSERT adds the masked key with rule ID and priority, writes the
       action and clears the counters
     - 9.1
     - line_rate, retire_reuse, command_errors
   * - 110
     - EXACT_DELETE removes the entry of the masked key
     - 9.1
     - delete_in_flight, hitless_update, tie_order
   * - 111
     - EXACT_DELETE disarms the rule's idle timer
     - 9.1, 11.2
     - spec_idle_timers (two exact rules and a ternary rule deleted in pass 1
       never expire through pass 6, two of them with their rule IDs reused
       without a timeout), spec_aging_pass
   * - 112
     - EXACT_MODIFY rewrites priority and action and keeps the counters
     - 9.1
     - hitless_update, command_errors
   * - 113
     - EXACT_MODIFY and TCAM_MODIFY set the timeout and re-arm the idle timer
     - 9.1, 11.2
     - event_overflow (a reported ternary and a reported exact rule of
       timeout 1, modified with timeout 1 by TCAM_MODIFY and EXACT_MODIFY,
       report again, a reported exact rule modified to timeout 0 does not,
       and an exact rule of timeout 0 modified to timeout 1 reports)
   * - 114
     - TCAM_WRITE fills an invalid slot, and with retire_en invalidates the
       retire slot at the same commit point
     - 9.1
     - tcam_retire_hitless, retire_reuse
   * - 115
     - TCAM_MODIFY rewrites priority and action of a valid slot
     - 9.1
     - tcam_retire_hitless, command_errors
   * - 116
     - TCAM_DELETE makes a valid slot invalid and disarms its rule
     - 9.1
     - rewrite, tie_order, event_overflow
   * - 117
     - PROFILE_SET sets the profile of an empty bank
     - 9.1
     - every test (setup_profiles)
   * - 118
     - STATS_READ returns the packet count in data0 and the byte count in
       data1, and clears with clear = 1
     - 9.1, 9.2
     - stats_under_load, stats_edge, rule_hit_every_cycle
   * - 119
     - NOP and opcodes 9 to 15 complete BAD_ARG
     - 9.1
     - reset_doorbell, register_map, command_errors
   * - 120
     - A command whose status is not OK changes no table, action, counter or
       idle timer
     - 9.2
     - command_errors (tables, actions, counters), spec_idle_timers (refused
       EXACT_INSERT, EXACT_MODIFY, EXACT_DELETE, TCAM_WRITE and TCAM_MODIFY
       aimed at an exact and a ternary rule of timeout 5, with timeout 1 after
       pass 1 and 60 after pass 3, and both rules expire once, between the
       markers of passes 4 and 6. The same batches insert the key and rule ID
       of the first of sixteen flows of one hash that fill both buckets and
       the stash of bank 0 (EXISTS), and a new flow of that hash under a new
       rule ID and the IDs of the three rules (FULL). The flow, of timeout 5
       and hit before the first pass, expires once between the markers of
       passes 5 and 7, no new rule ID expires, and later frames keep the
       actions and counters of the flow and the exact rule)
   * - 121
     - Argument checks come before EXISTS, NOT_FOUND and BUSY
     - 9.2
     - command_errors
   * - 122
     - NOT_FOUND for EXACT_DELETE or EXACT_MODIFY of an absent key and
       TCAM_MODIFY or TCAM_DELETE of an invalid slot
     - 9.2
     - hitless_update, command_errors
   * - 123
     - FULL when no way, no path of at most four moves and no stash entry is
       free
     - 9.2
     - full_insert, spec_idle_timers
   * - 124
     - BUSY for TCAM_WRITE to a valid slot and PROFILE_SET of a bank holding
       an entry
     - 9.2
     - tcam_retire_hitless, command_errors
   * - 125
     - BAD_ARG for a bank, rule ID, slot or retire slot out of range,
       retire_slot = slot, or a prefix above 32
     - 9.2
     - command_errors (bank and slot limits only where the field can exceed
       them)
   * - 126
     - Retiring an invalid slot has no effect and does not change the status
     - 9.2
     - command_errors
   * - 127
     - Every completion but a STATS_READ with status OK carries zero data
     - 9.2
     - every test (host bus model)
   * - 128
     - Keys looked up before a commit point see the old state and keys after
       it the new, never a mix
     - 9.3, 10.2
     - hitless_update, tcam_retire_hitless, line_rate
   * - 129
     - A delete or retire completes only after every frame looked up before
       its commit has been counted or dropped
     - 9.3, 10.2
     - delete_in_flight, retire_reuse
   * - 130
     - A removed rule's ID may be reused after the removing command's
       completion
     - 9.3, 10.2
     - retire_reuse
   * - 131
     - A TCAM_WRITE completes within 1,024 cycles of the response to its
       doorbell write under full line rate when no other command is queued or
       executing, drain excluded
     - 9.3
     - tcam_retire_hitless in part (the bound is checked from the doorbell
       with 64 cycles added)
   * - 132
     - A relocated rule keeps matching in every cycle of the move
     - 9.3, 10.2
     - hitless_update in part (as row 34). exact_path/relocate_hit looks up
       a key in every cycle of its move in the unit
   * - 133
     - An EXACT_INSERT completes within 500 cycles of its doorbell response,
       whatever its status
     - 9.4
     - full_insert (FULL), spec_insert_latency (OK into free ways, into the
       stash and after a move, then EXISTS for every key, under line rate on
       both ports, the posting taken from the rise of irq_o with only the cpl
       cause enabled), and at the engine exact_path/full_time (every FULL)
       and every exact_path test (every OK after a kick search)
   * - 134
     - A host that rings one insert per bound has at most two commands
       outstanding and no refused doorbell
     - 9.4, 10.2
     - full_insert
   * - 135
     - Table updates use only cycles without a key and never delay or drop a
       key
     - 10.1
     - line_rate, line_rate_paced, hitless_update
   * - 136
     - Each port's frames see commits in frame order
     - 10.1
     - every test (scoreboard versions per port)
   * - 137
     - A frame starting after a completion has been read is looked up after
       that commit
     - 10.1
     - every test (scoreboard versions)
   * - 138
     - Two commands on one rule are executed and completed in doorbell order
     - 10.2
     - hitless_update
   * - 139
     - A STATS_READ returns every hit that left L = 64 cycles before its
       doorbell response and none looked up after its completion
     - 10.2, 11.1
     - stats_edge, stats_under_load, every test with reads
   * - 140
     - A STATS_READ with clear returns and clears each hit exactly once
     - 10.2, 11.1
     - stats_under_load, rule_hit_every_cycle, stats_edge, overload
   * - 141
     - An expiry event may come before a delete's completion, never after it
     - 10.2
     - spec_aging_pass in part (42 to 48 exact and ternary deletes per point,
       rung from 90 cycles before to 30 cycles after their rule's report, with
       STATUS read back to back from before the doorbell until the completion
       is in and no event popped meanwhile. The deleted rule's event, placed
       by its order among the events read afterwards, must be in the queue in
       every read that shows the completion). An event queued after the
       completion but before the next read (reads 4 cycles apart at most) is
       not resolved, and no port can resolve it. A read samples both queue
       levels in one cycle, but the specification does not say which cycle
       of the access (sections 8.1 and 10.2), and irq_o places a change of one
       enabled cause only to within two cycles (section 12)
   * - 142
     - A completion between a queue read and an interrupt service keeps the
       cpl cause asserted
     - 10.2, 12
     - spec_irq (the pop of a completion already read answered from 12 cycles
       before to 6 after the next completion is due: that completion stays
       queued with the cpl cause and irq_o high, and writes to IRQ_STATUS and
       ERROR do not clear it. Both orders occur)
   * - 143
     - A read and a write of one register in one cycle return the old or the
       new value
     - 10.2
     - spec_register_order (reads of seven registers offered from 3 cycles
       before to 3 after a write of the same register return only the old or
       the new value, the old one when the read ends before the write is
       accepted and the new one when it starts after the response. Handshakes
       in one cycle occur and return the old value)
   * - 144
     - Counters are 64-bit and wrap
     - 11.1
     - spec_counter_wrap64 (packet and byte counters of an exact and a ternary
       rule preloaded a few counts short of 2^64 in both lanes by hierarchical
       name in the testbench, then counted across the wrap by frames on both
       ports and read with and without clear)
   * - 145
     - EXACT_INSERT and TCAM_WRITE clear the rule's counters before the
       commit point
     - 11.1
     - retire_reuse
   * - 146
     - A rule hit on every cycle is counted without loss while STATS_READ and
       aging progress
     - 11.1
     - rule_hit_every_cycle, overload
   * - 147
     - A STATS_READ posts its completion within 96 cycles of its doorbell
       response under any load
     - 11.1
     - stats_under_load, overload
   * - 148
     - The hit bit is cleared only by the aging scan, EXACT_INSERT and
       TCAM_WRITE
     - 11.1
     - spec_idle_timers (two exact rules of timeout 1, hit before the first
       pass and then given a STATS_READ with or without clear, one of them
       also an EXACT_MODIFY, expire once between the markers of passes 1
       and 3 and not before a second pass can start)
   * - 149
     - Insert and write make a rule active and unreported with idle count 0
     - 11.2
     - stats_under_load, event_overflow
   * - 150
     - A rule with timeout T > 0 offers EXPIRY (rule ID, info 0) at the T-th
       visit with its hit bit clear
     - 11.2
     - stats_under_load, overload, event_overflow
   * - 151
     - A visit that finds the hit bit set makes the idle count 0
     - 11.2
     - spec_idle_timers (the rules of timeout 1 of row 148, and a rule of
       timeout 5 hit before the first pass that expires between the markers
       of passes 5 and 7, while rules of timeout 5 that are never hit expire
       between those of passes 4 and 6)
   * - 152
     - The idle count saturates at 65,535
     - 11.2
     - unchecked. No fce_nic test brings an idle count near 65,535
   * - 153
     - An accepted event marks the rule reported, and it raises no further
       event until inserted again or modified
     - 11.2
     - stats_under_load, event_overflow
   * - 154
     - A hit does not re-arm a reported rule
     - 11.2
     - spec_idle_timers (a rule of timeout 1 hit after its event raises no
       second event through pass 6)
   * - 155
     - A refused event counts EVT_DROPS, sets ERROR.evt_overflow and is
       offered again at the next pass
     - 11.2
     - event_overflow
   * - 156
     - A deleted rule raises no event
     - 11.2
     - event_overflow (TCAM_DELETE)
   * - 157
     - A tick during a pass is skipped
     - 11.2
     - spec_aging_pass (with a tick of 2 x (RULE_IDS - 1) - 1 cycles, the
       marker rule of pass m expires no earlier than (m - 1) x 2 ticks after
       the tick is set)
   * - 158
     - A pass visits at most one rule ID every two cycles
     - 11.2
     - spec_idle_timers (with a tick of one cycle, the marker rule of pass m
       expires no earlier than (m - 1) x 2 x (RULE_IDS - 1) cycles after the
       tick is set)
   * - 159
     - A pass ends within P = 11 x RULE_IDS cycles of its tick under any load
     - 11.2
     - stats_under_load, overload
   * - 160
     - With AGE_TICK >= P an idle rule expires between (T - 1) x AGE_TICK - P
       and T x AGE_TICK + P after its insert
     - 11.2
     - stats_under_load, overload
   * - 161
     - The block never deletes an expired rule
     - 11.2
     - event_overflow (the expired rule is modified with status OK)
   * - 162
     - irq_o is high while IRQ_STATUS & IRQ_ENABLE is not zero and follows
       within two cycles
     - 12
     - spec_irq and spec_error_clear (rise and fall of irq_o after writes of
       IRQ_ENABLE, CPL_POP, EVT_POP of the last event, a refused doorbell and
       the ERROR clear, each within 2 cycles of the write response), spec_irq
       and spec_aging_pass (the rise on a completion and, with only the evt
       cause enabled, on 16 expiry events in spec_irq and the 16 that find
       the queue empty in spec_aging_pass, each no earlier than the accept of
       the last read that saw the queue empty and no later than 2 cycles
       after the read that saw an entry, with irq_o low before and high while
       the event stays queued), smoke, event_overflow
   * - 163
     - The cpl and evt causes equal queue not empty and fall only when the
       last entry is popped
     - 12
     - register_map (both causes set while their queues hold entries, and
       the evt cause falling at the pop of its only entry), spec_irq (the
       cpl cause read in IRQ_STATUS and irq_o high after a pop that leaves
       one of two completions queued, both low after the second pop),
       spec_error_clear (the evt cause read in IRQ_STATUS with one of 16
       events left and clear after the last pop)
   * - 164
     - The error cause is the OR of the ERROR bits and falls when they are
       cleared
     - 12
     - smoke, register_map, event_overflow
   * - 165
     - No port accepts a transfer during reset and until the synchronized
       reset ends
     - 13.1
     - every test (reset window monitor), reset_mid_traffic, reset_doorbell
   * - 166
     - A reset in mid-frame cuts a frame in progress on tx or exc
     - 13.1
     - reset_mid_traffic, reset_doorbell
   * - 167
     - Commands queued or executing at reset are lost without completion
     - 13.1
     - reset_doorbell
   * - 168
     - Reset clears registers, queues, counters, profiles and ternary valid
       bits and fills the token buckets
     - 13.1
     - reset_mid_traffic, spec_tokens (after a reset with no TOKEN_CFG write,
       10 misses in 10 cycles send the first 8 records and at most one more),
       and in the exception unit excp/reset_fill (TOKEN_CFGn at its reset
       value, a record offered every cycle from the first cycle after a first
       reset and after a reset in mid-traffic with the buckets emptied: exactly
       8 accepted back to back, the next 8 refused, a token again one period
       later). A bucket left short by reset is not visible at the top, because
       it refills within 8 x 16 cycles, before the initialization sweep ends
   * - 169
     - The sweep ends within RULE_IDS + 64 cycles and STATUS.ready shows it
     - 13.2
     - every test (start-up), reset_doorbell, both with 64 cycles of polling
       slack
   * - 170
     - During the sweep registers work and doorbells queue commands that
       start after it
     - 13.2
     - reset_doorbell
   * - 171
     - A frame arriving during the sweep is dropped as not-ready and counted
     - 13.2
     - spec_reset_sweep (frames every 4 cycles on both ports from the reset
       release: every frame that arrives before the last STATUS read with ready
       = 0 is dropped with no tx frame and no record, every one after the first
       read with ready = 1 is delivered, and DROP_NOT_READY equals the frames
       not delivered), reset_mid_traffic
   * - 172
     - A frame arriving after STATUS.ready has read 1 is never dropped as
       not-ready
     - 13.2
     - reset_mid_traffic
   * - 173
     - An AXI4-Lite access offered during reset or in its first cycle after
       waits and completes normally
     - 13.2
     - reset_mid_traffic, reset_doorbell
   * - 174
     - A command ignores the staging fields it does not use
     - 8.4
     - command_errors (every refused command and both modifies of the test
       sent with random bits in every staging field that their opcode does
       not use, and an EXACT_DELETE with random priority, action and rule
       ID that removes exactly its keyed entry, checked by frames and
       STATS_READ)
   * - 175
     - An IPv4 address is carried in IPv4-mapped form, and a frame without a
       valid IPv4 header has zero addresses
     - 3.1, 3.2
     - parse_directed, wide_prefixes_nic (a non-IPv4 frame misses once a
       prefix reaches the mapped form's 0xFFFF)
   * - 176
     - The parser sets tun_vni, ip_label, tunnel, parse_incomplete and the user
       flags to zero
     - 3.2
     - wide_records (key beat), parse_directed
   * - 177
     - A profile prefix of 0 to 128 bits cuts ip_src and ip_dst to their
       leading bits, and an IPv4 prefix of n bits is one of 96 + n
     - 4.1
     - wide_prefixes_nic (prefixes 0 and 96 + n for n = 0, 1, 8, 24, 31 and
       32, frames flipping the last bit inside and the first bit outside)
   * - 178
     - PROFILE_SET with a prefix above 128 completes BAD_ARG
     - 4.1, 9.2
     - command_errors (prefixes 129 and 255)
   * - 179
     - A ternary slot holds a 512-bit value and mask
     - 4.2
     - wide_prefixes_nic (masks of all 512 bits, a value with a reserved bit
       set never hits)
   * - 180
     - An IPv4 rule and an IPv6 rule of the same leading bits each match only
       their own family
     - 3.1
     - family_split_nic (ternary and exact pairs)
   * - 181
     - Records raised by both ports in one cycle with tokens are both sent
       whole, with 3 beats for a frame of 64 bytes or less and 4 otherwise
     - 7.1, 7.2
     - wide_records
   * - 182
     - The staging registers hold a 16-word key and mask at 0x200 and 0x240
     - 8.2, 8.4
     - register_map, every test that installs ternary rules
   * - 183
     - A frame is parsed by a chain of steps directed by the parse graph,
       the first matching transition of lowest index deciding, and a step
       without a match ending the parse after its header
     - 3.2, 3.3
     - must_parse, ipv6_ext, custom_geneve, graph_user_flags
   * - 184
     - An L2 step takes up to two tags whose TPID is an enabled TPID of
       the graph, and a third tag is the EtherType
     - 3.2
     - must_parse, custom_geneve (third TPID value), parse_directed
   * - 185
     - The header checks come in the order of the specification's table:
       a byte read past byte 191, the window end, the frame end, the IPv4
       and IPv6 versions, a malformed transition
     - 3.2
     - parse_limits, graph_user_flags
   * - 186
     - A step runs in the first stage in which its bytes are usable (beat
       1 from stage 4, beat 2 from stage 6), so the key does not depend
       on the pacing, and a parse not ended after stage 10 sets
       parse_incomplete
     - 3.2
     - must_parse (back to back and paced), parse_limits (eleventh stage)
   * - 187
     - Key fields come from the recorded headers after the last tunnel
       header, with tun_vni, tunnel and the OR of the user bits of the
       matching transitions of the steps that fail no header check above
       them
     - 3.2
     - must_parse, line_rate_v6, custom_geneve, graph_user_flags
   * - 188
     - ip_proto of IPv6 is the next header of the last extension or
       fragment header, and ip_fragment of IPv6 comes from its fragment
       header
     - 3.2
     - ipv6_ext
   * - 189
     - Every graph register resets to the reset graph, state 0 is read-
       only, and reserved bits read 0
     - 3.3, 3.5, 8.7
     - graph_regs, register_map
   * - 190
     - With the reset graph every frame receives the release 1.0 key, and
       a VXLAN frame keeps its outer fields in the key
     - 3.5
     - dr26_families, every release 1.0 test
   * - 191
     - The IPv6 and VXLAN graph of the specification parses every frame
       of the must-parse list in full
     - 3.6
     - must_parse, ipv6_ext, line_rate_v6
   * - 192
     - Frames whose first beat comes in or after the cycle of bvalid of
       the commit take the new graph, earlier frames the old, on both
       ports, idle or not
     - 3.4
     - commit_traffic, commit_idle
   * - 193
     - A commit is pending until the old graph's last frame has left
       stage 10, at most 12 cycles after bvalid, then done is set and the
       graph cause raised
     - 3.4, 12
     - commit_traffic, commit_idle, graph_regs
   * - 194
     - During a pending commit, writes to the graph and a second commit
       get SLVERR and change nothing, and reads return the committed
       graph
     - 3.4
     - commit_pending_write
   * - 195
     - A reset, also in mid-commit, returns both copies to the reset
       graph with GRAPH_STATUS zero
     - 3.4, 13.1
     - commit_reset
   * - 196
     - An IP or L4 edit on a tunneled frame sends it to the host with
       reason TUNNEL_EDIT, not delivered and counted in EDIT_HOST, and
       its L2 edits act on the outer Ethernet header
     - 5.2, 5.3
     - dr27_tunnel_edits, rewrite_v6
   * - 197
     - An edit that writes a byte past byte 127 sends the frame to the
       host with reason REACH, counted in EDIT_HOST
     - 5.2, 5.3
     - rewrite_v6
   * - 198
     - On IPv6 the DSCP edit writes the upper six bits of the traffic
       class, dec_ttl the hop limit with the TTL drop at 0 or 1, and the
       address edits do not apply
     - 5.2, 5.3
     - rewrite_v6
   * - 199
     - An IPv6 UDP checksum is always updated and never made zero, and
       edited frames carry valid checksums
     - 5.4
     - rewrite_v6 (scapy, and tshark through make rewrite)
   * - 200
     - Record metadata carries the reason at bits 44:42 with codes 1 to 5
     - 7.1
     - wide_records, rewrite_v6, dr27_tunnel_edits
   * - 201
     - EDIT_HOST at 0x3C of each port block counts the frames not
       delivered for an edit, and enters the accounting identities
     - 6.6, 8.6
     - rewrite_v6, dr27_tunnel_edits, register_map, late_store_forward

Of the 201 statements, 196 are checked, 4 are checked in part (rows 29,
34, 132 and 141) and 1 is unchecked (row 152).

3.3 Specification trace, lookup variant
---------------------------------------

The table below traces each normative statement of the interface
specification that applies to ``inv_fce_lookup`` (a number, a rule, an
ordering, a register effect or an error response) to the section of the
specification that makes it and to the fce_lookup tests whose checks fail
when the statement is broken. A test that only exercises a feature is not
named, and neither are the unit testbenches, except that the insert bound
of section 9.4 also names the exact_path tests that time every insert at
the engine (section 3.1). A statement that no
fce_lookup test checks is marked unchecked, and a statement checked in part
names the part left unchecked. "Every test" stands for the
checks that each test makes: every result against the model, every
completion against its command, the reset window monitor and the sweep
time at start-up. The specification excludes its sections 3.2, 5.2 to 5.4,
6 and 7 from the lookup variant, and only its rule for ``key_i`` is traced
from section 3.2.

.. list-table:: Specification trace, lookup variant
   :header-rows: 1
   :widths: 6 52 10 32

   * - No.
     - Statement
     - Section
     - Tests
   * - 1
     - Rule IDs run from 0 to RULE_IDS - 1
     - 1.2
     - bad_args, reserved_action
   * - 2
     - TCAM_SLICE_BITS is not visible at the ports
     - 1.2
     - random (slice4 point, run by ``make regress`` only)
   * - 3
     - No transfer takes place during reset and the two synchronizer cycles
     - 1.3, 13.1
     - every test (reset window monitor), reset_mid_traffic
   * - 4
     - res_meta_o returns the key's key_meta_i
     - 2.2, 14.2
     - every test (result matching)
   * - 5
     - key_i is used as given, in_port and flags included
     - 3.2
     - worked_example, random
   * - 6
     - A profile masks the enabled fields and the IP prefixes
     - 4.1
     - worked_example, random, bad_args
   * - 7
     - After reset every profile is zero and every key masks to zero
     - 4.1, 13.1
     - reset_mid_traffic
   * - 8
     - A bank matches K & mask_b and holds a masked key once
     - 4.1
     - random, table_fill
   * - 9
     - Command keys may be unmasked and are masked by the bank
     - 4.1
     - random
   * - 10
     - The bucket pair of a masked key follows CRC-32C with the bank seed
     - 4.1
     - full_insert
   * - 11
     - Each bank reaches 90% occupancy before its first FULL
     - 4.1
     - table_fill
   * - 12
     - A valid slot matches when ((K xor value) & mask) == 0
     - 4.2
     - worked_example, random
   * - 13
     - Invalid slots never match
     - 4.2
     - random, tie_order
   * - 14
     - The highest priority wins, unsigned, larger first
     - 4.3
     - worked_example, random, tie_order
   * - 15
     - At equal priority a lower bank wins over a higher bank
     - 4.3
     - tie_order
   * - 16
     - At equal priority any bank wins over the ternary table
     - 4.3
     - tie_order
   * - 17
     - At equal priority a lower slot wins over a higher slot
     - 4.3
     - tie_order
   * - 18
     - Priority 0 is a hit
     - 4.3
     - tie_order
   * - 19
     - A miss returns hit, rule ID, priority and action as 0
     - 2.2, 4.3
     - every test (result matching)
   * - 20
     - The action is the one last written for the rule ID
     - 4.3
     - random, tie_order
   * - 21
     - The action follows a rule moved by the exact engine
     - 4.3
     - insert_load in part (inserts into banks filled to 85% under keys on
       two cycles of three, every result equal to the model's). The test
       does not count the inserts that move an entry, which
       exact_path/relocate_hit checks in the unit
   * - 22
     - An action of kind 3 completes BAD_ARG and changes nothing
     - 5.1, 9.2
     - reserved_action
   * - 23
     - Action bits map onto CMD_ACT0 to CMD_ACT7
     - 5.1, 8.4
     - random, register_map
   * - 24
     - Address bits 1:0, wstrb, awprot and arprot are ignored
     - 8.1
     - register_map
   * - 25
     - A write to a read-only register is ignored with OKAY
     - 8.1
     - register_map, smoke
   * - 26
     - A write-only register reads 0 with OKAY
     - 8.1
     - smoke, register_map
   * - 27
     - An unmapped offset gets SLVERR and reads 0
     - 8.1, 8.2
     - register_map, smoke
   * - 28
     - Writes take effect in the order of their responses
     - 8.1
     - spec_register_order (24 STATS_READ commands of four rules staged and
       rung back to back, each returning the counters of the rule ID written
       just before its doorbell, and repeated writes of CMD_SEED, IRQ_ENABLE
       and RESERVE keeping the last value)
   * - 29
     - Reserved bits read 0 and are ignored on write
     - 8.1
     - register_map
   * - 30
     - Every register has its reset value
     - 8.2
     - register_map, reset_mid_traffic
   * - 31
     - 0x140 to 0x17C is unmapped in the lookup variant
     - 8.2
     - register_map, smoke
   * - 32
     - CONFIG holds the build parameters and lookup_variant = 1
     - 8.3
     - smoke, register_map
   * - 33
     - STATUS shows ready, cmd_full, cmd_busy and the queue levels
     - 8.3
     - register_map, reset_mid_traffic, reset_doorbell, evt_overflow
   * - 34
     - IRQ_STATUS shows the cpl, evt and error causes
     - 8.3
     - register_map, evt_overflow
   * - 35
     - ERROR bits clear by a written 1
     - 8.3
     - register_map, evt_overflow
   * - 36
     - An ERROR bit set in the cycle of its clear stays set
     - 8.3, 10.2
     - spec_register_order (ERROR.evt_overflow cleared in the cycle of a
       refused expiry event, placed by irq_o against clears one cycle before
       and one cycle after, stays set)
   * - 37
     - AGE_TICK = 0 stops aging
     - 8.3
     - smoke, register_map (no event with AGE_TICK at 0 since reset),
       spec_age_stop (AGE_TICK written 0 inside the first pass of a one-cycle
       tick: the 16 ternary rules of timeout 1 spread over the rule IDs all
       expire, at least one offered after the write, and none of the 16 of
       timeout 2 beside them up to two pass bounds after the tick was set)
   * - 38
     - DB_REFUSED and EVT_DROPS count refusals
     - 8.3
     - register_map, reset_mid_traffic, evt_overflow
   * - 39
     - DB_REFUSED and EVT_DROPS wrap from 0xFFFFFFFF to 0
     - 8.3
     - spec_counter_wrap (EVT_DROPS) and spec_command_fifo (DB_REFUSED), each
       preloaded to 0xFFFFFFFE by hierarchical name in the testbench and then
       counted across the wrap by refused events and doorbells
   * - 40
     - MISS_CFG and TOKEN_CFGn read and write with no effect
     - 8.3, 14.3
     - smoke, register_map
   * - 41
     - Staging registers keep their values after a doorbell
     - 8.4
     - register_map
   * - 42
     - A command ignores the staging fields it does not use
     - 8.4
     - random, bad_args
   * - 43
     - Both queues hold 16 entries
     - 8.5
     - register_map, evt_overflow
   * - 44
     - Head reads do not pop, a pop removes the oldest entry
     - 8.5
     - register_map, every test (host bus model)
   * - 45
     - A pop of an empty queue has no effect
     - 8.5
     - smoke, register_map
   * - 46
     - Head and data registers of an empty queue read 0
     - 8.5
     - every test (host bus model), smoke
   * - 47
     - FRAMES_IN, BYTES_IN, HITS and MISSES count keys and results
     - 8.6
     - every test (settle)
   * - 48
     - Every other counter of the block reads 0
     - 8.6
     - every test (settle)
   * - 49
     - The port counters wrap at 32 bits
     - 8.6
     - spec_counter_wrap (FRAMES_IN, BYTES_IN, HITS and MISSES preloaded just
       below 2^32 by hierarchical name in the testbench, then counted across
       the wrap by keys)
   * - 50
     - The port counters are cleared only by reset
     - 8.6
     - reset_mid_traffic
   * - 51
     - Commands execute in FIFO order, one completion each, in order
     - 9
     - every test (host bus model), random
   * - 52
     - A full completion queue delays commands and loses none
     - 9
     - register_map, reset_mid_traffic
   * - 53
     - A doorbell with 8 commands waiting gets SLVERR, sets ERROR and
       DB_REFUSED and is not queued
     - 9
     - register_map, reset_mid_traffic
   * - 54
     - The executing command does not count against the 8 entries
     - 9
     - spec_command_fifo (a command held by RESERVE = 0 under a key in every
       cycle, exactly 8 doorbells queued behind it and the ninth refused)
   * - 55
     - NOP and opcodes 9 to 15 complete BAD_ARG and change nothing
     - 9.1, 9.2
     - reserved_action, reset_doorbell, random, bad_args
   * - 56
     - The tag is returned in the completion
     - 9.1
     - every test (host bus model)
   * - 57
     - EXACT_INSERT adds the masked key and writes the action
     - 9.1
     - random, counters_directed
   * - 58
     - EXACT_INSERT and TCAM_WRITE clear the rule's counters
     - 9.1, 11.1
     - delete_in_flight
   * - 59
     - EXACT_INSERT and TCAM_WRITE arm the idle timer
     - 9.1, 11.2
     - smoke, reserve_updates, accept_rate, spec_age_collision
   * - 60
     - EXACT_DELETE and TCAM_DELETE remove the rule
     - 9.1
     - random, tie_order
   * - 61
     - A delete or a retire disarms the rule's idle timer
     - 9.1, 11.2
     - age_rules, spec_age_collision
   * - 62
     - EXACT_MODIFY and TCAM_MODIFY rewrite priority and action
     - 9.1
     - random, tie_order
   * - 63
     - TCAM_MODIFY sets the timeout and re-arms the timer
     - 9.1, 11.2
     - smoke, reserve_updates, age_rules
   * - 64
     - EXACT_MODIFY sets the timeout and re-arms the timer
     - 9.1, 11.2
     - age_rules, spec_age_collision
   * - 65
     - TCAM_WRITE with retire_en invalidates the retire slot at its commit
       point
     - 9.1, 9.3
     - random
   * - 66
     - PROFILE_SET sets the profile of an empty bank
     - 9.1
     - every test (setup), random
   * - 67
     - STATS_READ returns packets and bytes, and clears them with clear = 1
     - 9.1, 11.1
     - counters_directed, lane_toggle, accept_rate, credit_window
   * - 68
     - A status other than OK changes no table, action, counter or timer
     - 9.2
     - reserved_action, table_fill, full_insert, bad_args,
       spec_refused_insert (EXACT_INSERT refused with EXISTS and FULL while
       passes run back to back, with timeout 1 after pass 1 and 60 after pass
       3, naming two unused rule IDs, a deleted rule's ID and the IDs of three
       rules of timeout 5 hit before the first pass. No refused ID expires,
       the three expire once between the markers of passes 5 and 7, and later
       keys find their priorities, actions and counters, and the deleted
       rule's counters, unchanged)
   * - 69
     - Argument checks come before EXISTS and BUSY
     - 9.2
     - bad_args
   * - 70
     - EXISTS for an insert of a present masked key
     - 9.2
     - table_fill, random, spec_refused_insert
   * - 71
     - NOT_FOUND for an absent key or an invalid slot
     - 9.2
     - random
   * - 72
     - FULL when no way, path or stash entry is free
     - 9.2
     - table_fill, full_insert, spec_refused_insert
   * - 73
     - BUSY for TCAM_WRITE to a valid slot or PROFILE_SET of a bank in use
     - 9.2
     - random
   * - 74
     - BAD_ARG for bank >= NUM_BANKS
     - 9.2
     - bad_args (not encodable at the maximum point), random
   * - 75
     - BAD_ARG for rule_id >= RULE_IDS
     - 9.2
     - bad_args, reserved_action
   * - 76
     - BAD_ARG for slot or retire_slot >= TCAM_ENTRIES
     - 9.2
     - bad_args (not encodable at the maximum point)
   * - 77
     - BAD_ARG for retire_en with retire_slot = slot
     - 9.2
     - bad_args
   * - 78
     - BAD_ARG for a prefix length above 32
     - 9.2
     - bad_args, random
   * - 79
     - Retiring an invalid slot has no effect on the status
     - 9.2
     - random
   * - 80
     - Only STATS_READ with OK carries data, every other completion 0
     - 9.2
     - every test (host bus model), bad_args
   * - 81
     - A command has one commit point, before which keys see the old state
       and after which they see the new
     - 9.3, 10.1
     - random, reserve_updates, tie_order
   * - 82
     - A removing command completes after drain, with final counters
     - 9.3, 14.3
     - spec_drain_read (the completion of EXACT_DELETE, TCAM_DELETE and a
       retiring TCAM_WRITE raises irq_o no earlier than the result of the last
       key that hit the rule, and a STATS_READ queued behind it returns every
       hit. A completion that skips the drain fails it, section 5.1),
       delete_in_flight
   * - 83
     - A removed rule ID can be reused at its completion
     - 9.3, 10.2
     - delete_in_flight
   * - 84
     - TCAM_WRITE completes within 1,024 cycles under load
     - 9.3
     - reserve_updates, lane_toggle (with polling)
   * - 85
     - A rule moved by an insert keeps matching in every cycle
     - 9.3, 10.2
     - insert_load in part (as row 21). exact_path/relocate_hit looks up a
       key in every cycle of its move in the unit
   * - 86
     - EXACT_INSERT completes within 500 cycles, OK or FULL
     - 9.4
     - insert_load, full_insert, and at the engine exact_path/full_time
       (every FULL) and every exact_path test (every OK after a kick search)
   * - 87
     - An EXACT_INSERT that completes EXISTS does so within 500 cycles
     - 9.4
     - spec_command_fifo (EXACT_INSERT of 16 present keys of one hash, in the
       buckets and the stash, completes EXISTS within 500 cycles under keys)
   * - 88
     - One insert at a time at that pace is never refused
     - 9.4
     - insert_load, full_insert
   * - 89
     - Keys are looked up one per cycle in the order accepted
     - 10.1
     - every test (result matching)
   * - 90
     - Table updates never delay or drop a key
     - 10.1
     - smoke, random, counters_directed (reservation monitor), accept_rate
   * - 91
     - A key accepted after a completion is read sees its commit
     - 10.1
     - random, reserve_updates, lane_toggle, tie_order
   * - 92
     - Two commands on one rule run in doorbell order
     - 10.2
     - random
   * - 93
     - A hit sees the old rule or the new one, never a mix
     - 10.2
     - random
   * - 94
     - STATS_READ returns every hit that left L = 64 cycles before its response
       and none looked up after its completion
     - 10.2, 11.1
     - every test with reads (window check)
   * - 95
     - STATS_READ with clear returns each hit exactly once
     - 10.2, 11.1
     - counters_directed, lane_toggle, accept_rate, credit_window
   * - 96
     - An insert stream into a full bank completes FULL with no backlog
     - 10.2
     - full_insert
   * - 97
     - An expiry event of a deleted rule is never queued after the delete's
       completion
     - 10.2
     - spec_age_collision (96 deletes, due and one visit from due, in a
       bucket and in the stash, rung from 8 cycles before to 8 after the
       predicted visit, with the command and the visit in consecutive read
       slots in both orders. An event must be queued before the
       completion, and a rule that is not due raises none), and
       spec_aging_rules in part (deletes at offsets of -105 to +20 cycles
       around the expiry of due rules, with STATUS read back to back and no
       event popped meanwhile. The rule's event, placed by its order among the
       events read afterwards, must be in the queue in every read that shows
       the completion). An event queued after the completion but before the
       next read (reads 8 cycles apart at most) is not resolved, and no port
       can resolve it. A read samples both queue levels in one cycle, but the
       specification does not say which cycle of the access (sections 8.1
       and 10.2), and irq_o places a change of one enabled cause only to
       within two cycles (section 12)
   * - 98
     - A cpl cause cannot be cleared by a write
     - 10.2, 12
     - register_map
   * - 99
     - Every hit adds one packet and key_len_i bytes
     - 11.1, 14.2
     - counters_directed, lane_toggle, accept_rate, credit_window
   * - 100
     - The 64-bit rule counters wrap
     - 11.1
     - spec_counter_wrap (both counter lanes of a rule preloaded near 2^64 by
       hierarchical name in the testbench, then counted across the wrap by hits
       and read with and without clear)
   * - 101
     - The hit bit is cleared only by the scan, EXACT_INSERT and TCAM_WRITE
     - 11.1
     - spec_aging_rules (a rule hit once and then given STATS_READ, STATS_READ
       with clear, EXACT_MODIFY, TCAM_MODIFY or a failing EXACT_INSERT,
       TCAM_WRITE, delete, modify, PROFILE_SET or NOP reports one pass after
       its idle partner, and after a delete and reinsert in the same pass)
   * - 102
     - A rule hit on every cycle is counted without loss while reads and aging
       progress
     - 11.1
     - accept_rate, credit_window, lane_toggle
   * - 103
     - STATS_READ completes within 96 cycles at any key rate
     - 11.1
     - reserve_updates, accept_rate, credit_window
   * - 104
     - A hit clears the idle count
     - 11.2
     - age_rules
   * - 105
     - The idle count saturates at 65,535
     - 11.2
     - spec_counter_wrap (idle counts preloaded to 65,535 and 65,534 by
       hierarchical name in the testbench. The rules report at the next visit
       for timeouts 9 and 65,535 and never for timeout 0)
   * - 106
     - An idle rule with timeout 1 is reported at its first visit
     - 11.2
     - smoke, accept_rate, reserve_updates
   * - 107
     - An idle rule with timeout T is reported at the T-th idle visit
     - 11.2
     - age_rules
   * - 108
     - A reported rule raises no further event until inserted or modified
     - 11.2
     - smoke, evt_overflow, age_rules
   * - 109
     - An event refused by a full queue counts in EVT_DROPS, sets ERROR and is
       offered again
     - 11.2
     - evt_overflow
   * - 110
     - A pass takes at least 2 x RULE_IDS and at most 11 x RULE_IDS cycles
     - 11.2
     - reserve_updates
   * - 111
     - The expiry comes within T x AGE_TICK + P of the insert
     - 11.2
     - reserve_updates (T = 1)
   * - 112
     - The block never deletes an expired rule
     - 11.2
     - age_rules
   * - 113
     - irq_o is IRQ_STATUS & IRQ_ENABLE within two cycles
     - 12
     - evt_overflow, reset_doorbell
   * - 114
     - The cpl and evt causes fall only when the last entry is popped
     - 12
     - register_map in part (both causes set while their queues hold
       entries, the evt cause falling at the pop of its only entry, and the
       cpl cause read in IRQ_STATUS and irq_o high after a pop that leaves
       one of two completions queued). No fce_lookup test reads the evt
       cause after a pop that leaves an event queued
   * - 115
     - Commands queued at reset are lost without completion
     - 13.1
     - reset_mid_traffic, reset_doorbell
   * - 116
     - Reset empties the queues and clears counters, profiles and slots
     - 13.1
     - reset_mid_traffic
   * - 117
     - The sweep ends within RULE_IDS + 64 cycles, shown by STATUS.ready
     - 13.2
     - every test (start-up), reset_mid_traffic
   * - 118
     - Registers work and doorbells queue during the sweep
     - 13.2
     - reset_doorbell
   * - 119
     - key_ready_o is low during the sweep
     - 13.2, 14.1
     - reset_mid_traffic
   * - 120
     - An access in the first cycle after reset completes normally
     - 13.2
     - reset_mid_traffic, reset_doorbell
   * - 121
     - key_ready_o does not depend on key_valid_i
     - 14.1
     - random, counters_directed (reservation monitor)
   * - 122
     - RESERVE = N holds ready low in exactly one cycle of N, never for 0
     - 14.1
     - random, counters_directed, smoke
   * - 123
     - RESERVE = 1 holds ready low in every cycle
     - 14.1
     - spec_command_fifo (key_ready low in each of 3,000 cycles with a key
       offered while commands complete)
   * - 124
     - The credit holds ready low at most W / 4 + 40 cycles of any W
     - 14.1
     - credit_window
   * - 125
     - At RESERVE = 3 a key is accepted in exactly two of every three cycles
     - 14.1
     - accept_rate
   * - 126
     - Each key gives one result, exactly 21 cycles after acceptance, in key
       order
     - 14.2
     - every test (result matching)
   * - 127
     - key_i is 512 bits, and keys of IPv6 and IPv4-mapped addresses are
       looked up at one a cycle
     - 2.2, 14.1
     - wide_line_rate
   * - 128
     - A profile prefix of 0 to 128 bits cuts the addresses to their leading
       bits, and a ternary mask may cover all 512 bits
     - 4.1, 4.2
     - wide_prefixes
   * - 129
     - An IPv4 rule and an IPv6 rule of the same leading bits each match only
       their own family
     - 3.1
     - family_split
   * - 130
     - Each bank reaches 90% occupancy before its first FULL with random
       512-bit keys, and a FULL insert leaves the tables unchanged
     - 4.1, 9.2
     - wide_fill
   * - 131
     - A ternary write completes within 1,024 cycles under keys on every cycle
       the port accepts, and keys see the old or the new rule
     - 9.4, 10.1
     - wide_tcam_update

Of the 131 statements, 127 are checked and 4 are checked in part (rows
21, 85, 97 and 114), and none is unchecked.

4. Formal proofs
================

SymbiYosys checks the properties below at small sizes. Each bounded proof
states its depth in its .sby file and below, and section 4.1 lists the
steps of the relocation proof that are argued and not proved. The same
properties run as concurrent SVA in Verilator. ``make formal`` runs the
tasks listed in formal/tasks.txt, and a task that fails or ends in an
error fails the target. The jobs run together under one make job server, which sby
shares, so that as many tasks run at once as there are CPUs.

================================  ===========================================
Property                          Proof
================================  ===========================================
No counter increment is lost      formal/stats, bounded, depth 24
A ternary update is atomic        formal/tcam, bounded, depth 38 and 36, with
                                  a cover task
An installed exact key hits       formal/cuckoo, bounded, depth 30 from reset,
                                  depth 27 from a kick search and depth 15
                                  to 24 from each later move of a chain
The kick search reports only      formal/cuckoo_search, bounded, depth 40
valid paths
A failed kick search has walked   formal/cuckoo_search, unbounded, by
every pair                        induction of depth 2
================================  ===========================================

4.1 Installed exact keys
------------------------

The exact-key proof runs inv_exact_path with two banks. The solver picks
one key, rule ID and bank and drives keys, commands, slot grants and
rule-op completions within the port rules. The key counts as installed from
the cycle after its insert completes OK until a delete or modify of it is
issued, and every lookup of it in that time must hit with its rule ID
(dv/tb/exact_path/relocation_check.sv, bound into the exact_path testbench
as concurrent SVA). The tasks of formal/cuckoo are listed below. A run
time is the wall-clock time of the task on a machine of eight CPUs while
other jobs kept its load between 5 and 12, with the solver's own time in
parentheses. The tasks of formal/cuckoo were timed in separate sby runs,
two at a time. In a two-CPU run of .ci/run on the code before the ID
change, ``make formal`` took 1,254 s in all.

================  ===============================================  =====  =====  ===========================
Task              Start and size                                   Depth  In CI  Result
================  ===============================================  =====  =====  ===========================
reset             reset, 16 entries a bank, keys in the low 16     30     yes    pass, 66 s (22 s)
                  bits, free seeds
kick              an insert waiting for the kick search, any       27     yes    pass, 435 s (384 s)
                  reachable table image, reductions below
kick_stash        as kick, must write a stash insert and then      16     no     reached in step 14
                  compare a lookup of the installed tracked key
kick_relocated    as kick, must move the tracked key along a       27     no     reached in step 25
                  four-move path and compare a lookup that reads
                  the table after its old copy is overwritten
kick_moves        as kick, must complete a four-move insert that   40     no     reached in step 34
                  moves the tracked key while it is looked up
kick_capture      as kick, must capture the second move of a       27     no     reached in step 14
                  chain
chain_early       the read of a later move of a chain, lookup      15     yes    pass, 209 s (151 s)
                  in cycles 0 to 4
chain_late        as chain_early, lookup in cycles 5 to 8          19     yes    pass, 363 s (305 s)
chain_last        as chain_early from the last move, lookup in     21     yes    pass, 130 s (63 s)
                  cycles 9 to 10
chain_final       as chain_last, lookup in cycles 11 to 13         24     yes    pass, 215 s (160 s)
chain_commit      as chain_final, must commit a four-move chain    24     no     reached in step 22
                  and compare a lookup of the inserted key
chain_relocated   as chain_late, must overwrite the old copy of    19     no     reached in step 17
                  the tracked key in the third move of a
                  four-move chain and compare a lookup that
                  reads the table after that
chain_capture     as chain_early, must capture the next move       24     no     reached in step 13
chain_done        as chain_last, must complete the insert          24     no     reached in step 12
idle              any table image with the engine idle, 32         51     no     not run again
                  entries a bank, keys in the low 6 bits, no
                  lookups, asserting the image conditions
                  whenever the engine is idle again
================  ===============================================  =====  =====  ===========================

The ``reset`` task never reaches a kick search, because filling both
buckets of a key from empty tables takes far more than its 30 steps. The
``kick`` tasks therefore start where the search begins. The held command is
an insert of a key that is
absent from the bank, whose two buckets are full, and the engine waits in
its search state with the probe results captured. The bank holds any image
that a bank can reach: every valid entry in its own bucket of its half or
in the stash, no key twice, the entry count equal to the valid entries, and
the checker's mask equal to the profile's. The tracked key may be installed
in it. The kick search is cut out of the design. Its outputs are free, it
issues no reads, and it hands over either a failure or a path that is valid
against the table, as defined in section 4.2. That the image conditions
hold whenever the engine is idle is the job of the ``idle`` task, which did
not finish in an earlier run on the engine before its sequencer was split
out (no failure in steps 0 to 2 after 8 minutes) and was not run again, so
the starting image of the ``kick`` tasks rests on that argument.

In the fastest run the search hands over in cycle 0. A stash insert is
written in cycle 6. The first move of a four-move chain copies its entry in
cycle 10, and the second move overwrites the old copy in cycle 17. A lookup
reads the table 3 cycles after it is issued and is compared 9 cycles after
it is issued, and a clocked assertion reports in the step after the cycle
it samples. A depth of 27 therefore compares every lookup issued up to
cycle 16, which covers the stash insert and the complete relocation of the
first moved entry, whichever key that is. ``kick_stash`` and
``kick_relocated`` confirm that both lie inside the bound. The later moves
of the chain and its commit (``kick_moves`` completes the insert in step
34) lie beyond it and are taken over by the chain tasks. Runs that wait for
grants are mapped onto the fastest run by the reductions below.

The chain tasks start at the read of any move of a chain of two to four
moves but the first, once the moves before it have written their copies,
the rule op has completed and the slot pipeline is idle. The path registers
and the table image are free within the conditions of that point. The moves
still to come form a valid path as defined in section 4.2. The entry that
the starting move overwrites also sits in the way to which the move before
copied it, and that way is the only place where a key may sit twice. Every
other valid entry sits in its own bucket of its half or in the stash, and
the key of the held insert is absent. In the fastest run from such a start
the rows of the next move are captured in cycle 12 (``chain_capture``),
so its read is requested in cycle 7, seven cycles after the start as in the
kick tasks. After the last move the insert completes in cycle 11
(``chain_done``), and its table write acts in cycle 13, three cycles after
its grant. The single
lookup can hold back one grant by a cycle. Each run must therefore compare
the lookups issued in cycles 0 to 8 after the read of a move, and up to
cycle 13 after the read of the last move, when the inserted key becomes
installed. A later lookup is the first of the run that starts at the next
move, or it meets an idle engine whose writes have landed. Four tasks split
these cycles by the lookup's issue cycle, because each lookup cycle adds a
step of growing cost to a bounded run.

Every kick and chain task also checks the table at the capture of the move
after the one it starts at. The image must differ from the image at the
start only in the way that the starting move wrote, and that way must hold
the entry of the move's source way. Valid bits, key bits below 5 and rule
IDs are compared, as the other fields are tied or never compared. Because a
path uses no bucket twice in one half, the start conditions of the next
move then follow from those of the current one. The ``kick`` task makes
this check for the first move, from the image after the handover, so the
conditions hold at the read of every later move of a chain that the search
hands over. ``chain_commit`` and ``chain_relocated`` confirm that the
commit of a four-move chain and the relocation of the tracked key by a
later move, each followed by a compared lookup, lie inside the bounds of
``chain_final`` and ``chain_late``.

The kick and chain tasks use the reductions below. Each removes only
states that cannot occur or that another run of the same proof covers.

=================  ========================================================
Reduction          Reason
=================  ========================================================
Write-data fields  Key bits 5 and above, rule ID bits 1 and above and the
                   priority of the engine's write-data register, and the
                   same fields of the open stash entry, are tied to zero.
                   Every table and stash write takes its data from that
                   register, which the engine loads from rows it has read,
                   the probed key and the command, and an insert is only
                   taken with a rule ID below 2 at this size. These bits
                   are therefore zero in every reachable state, or for the
                   priority never compared. Invalid stash entries are never
                   compared.
Stash entries      Entries 1 to 7 hold rules whose keys have bit 255 set.
                   No key of the run has it, so these entries never match,
                   are never freed and are never written.
One bank           Commands and the tracked key use bank 0, and the engine's
                   bank register is tied to 0. Banks share no table state
                   and the engine serves one command at a time.
Zero seeds         The CRC is linear, so a seed adds a constant to each
                   bucket index and only renames the rows of a half.
Tracked key        Its key bits 5 and above and rule ID bits 1 and above are
                   zero, because no other key or rule is ever installed.
One lookup         One lookup, of the tracked key, at any cycle. A lookup
                   changes no table or engine state, and its result depends
                   only on the table image of its read cycle, so each lookup
                   of a longer run is the single lookup of another run.
Earliest timing    Slot grants, rule-op completions and the search handover
                   come as early as the port rules allow. A wait adds no
                   table write, so a run with waits shows its lookups the
                   same sequence of table images.
Lookup window      A chain task allows its lookup in a window of issue
                   cycles only. The windows of the four tasks together
                   cover every cycle that a run from a move read must
                   compare, as given above.
=================  ========================================================

The reductions to one lookup, the earliest timing and the lookup windows,
the single bank and the image conditions at idle are argued, not proved. So
is the step from a move read in the fastest run,
where the write of the move before is still in the slot pipeline, to the
idle pipeline at which a chain task starts. Only a run that waits for that
grant reaches that state, and the timing reduction maps the fastest run
onto it. The later moves of a chain are also checked in simulation, by the
same property in the exact_path testbench, by search_path_check, by the
engine's assertions and by the relocate_hit and kick_churn tests.

4.2 Kick search paths
---------------------

formal/cuckoo_search runs inv_cuckoo_search alone. One search starts in the
first cycle after reset. Its node lists and other registers without reset
start free, which covers whatever an earlier search leaves, because a start
reloads every control register of the search. The table is a free image of
32 entries with keys in their low 4 bits, held for the whole search,
because no table write falls inside one. The search's reads return in issue
order with the rows of that image, with at most 6 outstanding, and the full
flag of every queried bucket is that of the image. A valid path has one to
four moves. Node 0 is the probed bucket of the path's half, and every other
node lies in the other half from the node before it. Every node but the
last holds a valid entry in the chosen way whose key hashes to the next
node's bucket, the last node's way is free, and no bucket appears twice in
one half. When the search reports, every read must have returned, and a
reported path must be valid.

===========  ============================================  =====  =====  ===========================
Task         Schedule of reads                             Depth  In CI  Result
===========  ============================================  =====  =====  ===========================
eager        issued and returned as early as allowed       40     yes    pass, 67 s (45 s)
walk         issued and returned at any time, and a        2      yes    pass, 79 s (68 s)
             failed search must have walked every pair
complete     as eager, and a failed search must have no    92     no     no failure in steps 0 to
             valid path                                                  75, stopped after 1,126 s
                                                                         of solver time
paths        issued and returned at any time               23     no     pass, steps 0 to 22 of a
                                                                         run to depth 30 stopped
                                                                         there (243 s solver)
eager_two    as eager, must report a two-move path         20     no     reached in step 15
eager_three  as eager, must report a three-move path       24     no     reached in step 20
eager_four   as eager, must report a four-move path        40     no     reached in step 36
eager_fail   as eager, must report a failure               150    no     reached in step 91
===========  ============================================  =====  =====  ===========================

The results of ``complete``, ``paths`` and the four reach tasks were
taken by ``sby`` outside ``make formal``, and the run time of ``eager`` by
``make formal``, all on the RTL before the shared bucket functions of the
cuckoo package. ``eager`` and ``walk`` run in every ``make formal``.

The bound of ``eager`` contains searches that report paths of one to four
moves. A failure is first reported in step 91, so the check that a failed
search had no valid path of up to four moves needs the deeper ``complete``
task, which did not finish. With free read timing the proof reaches
depth 23 only, which holds paths of one to three moves in the fastest
timing.

The ``walk`` task proves the control half of that check for every depth.
Pairs are counted in breadth-first order, the root pair and then 4, 16 and
64 pairs of levels 1 to 3, and a pair is done once the check stage has
looked at its children or the search has skipped it because both its
nodes are dead. A failed search must report only after all 85 pairs are
done and with no read outstanding. The task is a k-induction of depth 2
with reads issued and returned at any time. The lemmas that make the
property inductive are
asserted in the same task: the issue pointer stays on a pair of levels 1
to 3 until every pair is issued, the search's count of outstanding reads
equals the reads in the queue and the capture register, the pipeline is
empty while no search is active, no pair read carries the tag of a fetch,
and every pair behind the issue pointer is done or in flight. A copy of
the search that never issues the last pair of level 3, and one that
reports before its pipeline drains, each fail the task. The walk does not
show that the node lists and the check stage compute the right children
from the table, so the absence of a valid path after a failure is still
checked in simulation only. Its run time is from the
search.sby job of ``make formal`` run on its own, where both tasks took
80 s.

search_path_check, bound into every exact_path test, asserts that a
reported path is valid against a shadow of the table, that no read is
pending when the search reports, that a failed search had no valid path
of up to four moves and walked every pair, and that every reported path is
among the paths that its own walk of the table finds.

The proof takes the full flag of every queried bucket from the image.
fill_flag_check, also bound into every exact_path test, checks that the
design keeps its flags in step with the table. It shadows the table from
the bank write ports, and a bucket's flag must be set exactly when every
way of the bucket's row is valid. The flags and the banks take a row write
at the same clock edge, so every flag of every bank is compared in every
cycle outside reset, and each flag that the search reads is compared in the
cycle it is read. A mismatch names the bank, half and bucket, the flag and
the entries of the row.

5. Mutants
==========

dv/mutants.tsv lists 31 deliberate test bugs, each a one-line fault drawn by
scripts/mutants.py with shuf on a fixed random source from the lines of the
units where an operator of its fixed list applies. A line that names a
valid, ready, state, count or similar signal counts as control logic, and
each unit's draw takes half of its rows from such lines. Thirty rows were
drawn first. M05 left the table when its line was removed, and a later
draw added M31 and M32 in the key arbiter. M25 and M26 left it when the
exception unit was rewritten for the two-beat record header, and a draw
on the new unit (seed 1) added M33 and M34. Each fault is applied to a copy
of the tree and run against the tests named in its row.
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

5.1 Planted faults of the specification trace tests
---------------------------------------------------

The faults below are deliberate test bugs as well. Each was applied to a
copy of the tree and run once, outside ``make mutants``, to show that a
test of the specification traces fails on the fault by its own
comparisons. Every fault but A10 and A11 was run on the code before the
tests of each top testbench were started from one list, and A10 and A11 on the code
before the ternary slice enables, the grouped action RAM write data and
the ID change. None was run again on the 512-bit key. The fault of C3 was
written against the bound of 32 of that code, and the bound is now 128. The error counts are those of these runs, and the line
numbers are those of the code on which each fault was run, and
that code has changed since, so a line may now hold other text. For ``command_errors`` and
``malformed_edits`` the copy was built with ``-DSYNTHESIS``, which
compiles out the RTL assertion macros, while the testbench kept its own
assertions. Every run was at the minimum point.

.. list-table:: Planted faults with the RTL assertions compiled out
   :header-rows: 1
   :widths: 6 22 26 24 22

   * - ID
     - Line
     - Fault
     - Caught by the test (assertions off)
     - With the RTL assertions on
   * - C1
     - rtl/ctrl/inv_ctrl_seq.sv:140
     - ``head_lookup = !head_act_reserved`` made ``1'b1``
     - command_errors, 57 errors (a reserved action kind completes OK or
       EXISTS instead of BAD_ARG)
     - stopped by ``seq_reserved_action_out``
   * - C2
     - rtl/lookup/inv_tcam_upd.sv:119
     - retire of the written slot itself no longer refused
     - command_errors, 24 errors (TCAM_WRITE retiring its own slot
       completes OK)
     - caught by the test
   * - C3
     - rtl/lookup/inv_cuckoo_seq.sv:327
     - source prefix bound 32 made 33
     - command_errors, 2 errors (prefix 33 completes BUSY)
     - caught by the test
   * - C4
     - rtl/lookup/inv_cuckoo_seq.sv:369
     - a refused PROFILE_SET writes the profile
     - command_errors, 52 errors (frames of bank 0's rule miss)
     - caught by the test
   * - C5
     - rtl/ctrl/inv_ctrl_seq.sv:142
     - STATS_READ rule bound check removed
     - command_errors, 3 errors (STATS_READ of RULE_IDS completes OK)
     - stopped by ``stats_host_rule_in_range``
   * - C6
     - rtl/ctrl/inv_ctrl_seq.sv:143
     - NOP read and cleared as STATS_READ
     - command_errors (data on a NOP completion and cleared counters)
     - caught by the test
   * - C7
     - rtl/lookup/inv_cuckoo_seq.sv:427
     - a NOT_FOUND EXACT_DELETE lowers the bank's entry count
     - command_errors (PROFILE_SET of a bank with an entry completes OK)
     - caught by the test
   * - C8
     - rtl/lookup/inv_tcam_upd.sv:284
     - TCAM_WRITE test inverted (mutant M30)
     - command_errors and malformed_edits, 37 and 59 errors
     - stopped by ``slot_rule_in_range``
   * - E1
     - rtl/packet/inv_edit_disp.sv:149
     - malformed IPv4 headers taken as complete
     - malformed_edits, 65 errors (byte differences, TTL drops)
     - stopped by ``ip_header_complete``
   * - E2
     - rtl/packet/inv_edit_disp.sv:316
     - L4 edit enable ``&&`` made ``||`` (mutant M24)
     - malformed_edits, 20 errors
     - caught by the test
   * - E3
     - rtl/packet/inv_edit_disp.sv:164
     - TTL decrement on malformed headers
     - malformed_edits, 61 errors
     - caught by the test
   * - E4
     - rtl/packet/inv_edit_disp.sv:315
     - frame marked IPv4 on a malformed header
     - malformed_edits, 20 errors
     - stopped by ``ip_header_complete``
   * - E5
     - rtl/packet/inv_edit_rewrite.sv:151
     - IPv4 checksum rewritten on every frame
     - malformed_edits, 30 errors
     - caught by the test
   * - E6
     - rtl/packet/inv_edit_disp.sv:296
     - VLAN SET dropped on malformed frames
     - malformed_edits, 8 errors (outer TCI of the tagged malformed frames)
     - not run

The faults below were planted in the same way against the tests of the
trace rows closed last. Each was applied to a copy and run at the minimum
point (A10 also at every point of age/slot_collide), and each is caught
by the named test's own comparisons, except A11.

The removal of the age unit's read-modify-write forwarding (A10) is caught
by fce_lookup/spec_age_collision, which rings modifies, inserts and deletes
of a rule in every cycle from 8 before to 8 after the aging scan's visit of
that rule. The test counts, from the age entries read by hierarchical name,
the trials in which the command and the visit took consecutive read slots,
and fails unless both orders occur for every kind of command. The unit
tests age/slot_collide and age/forward_race catch it as well.

An EXACT_DELETE that completes without waiting for its age operation (A11)
is not caught. Row 141 of section 3.2 and row 97 of section 3.3 depend on
the order, because a visit between the completion and the age operation
could queue an event of the deleted rule after the completion. The
completion also waits for the commit to settle and for the drain of
section 9.3 of the specification, and in every delete of
spec_age_collision, in a bucket or in the stash, irq_o rose at least 12
cycles after the age entry was written, with or without the fault. This
was measured before the rule operation was registered in inv_ctrl, which
writes the age entry one cycle later and leaves about 11 cycles. The
age unit issues command operations ahead of scan updates, so the margin
does not shrink under load. The fault therefore has no effect at the
ports in this design. The argument is not proved.

.. list-table:: Planted faults of the trace tests
   :header-rows: 1
   :widths: 6 26 30 38

   * - ID
     - Line
     - Fault
     - Caught by
   * - D1
     - rtl/lookup/inv_lookup_cmd.sv:155
     - completion no longer waits for the drain (``&& !drain_busy`` removed)
     - fce_lookup/spec_drain_read, 5 errors: EXACT_DELETE, TCAM_DELETE and a retiring TCAM_WRITE complete one cycle before the result of their last hit, and the STATS_READ behind them misses 2 hits. The test passes on the unchanged tree
   * - P1
     - rtl/pkg/inv_pkg.sv, bucket B
     - bucket B taken one hash bit lower
     - fce_nic/spec_profile_hash (a pair key completes OK, FULL expected)
   * - P2
     - rtl/pkg/inv_pkg.sv, CRC32C_POLY
     - CRC-32 polynomial in place of CRC-32C
     - fce_nic/spec_profile_hash
   * - P3
     - rtl/pkg/inv_pkg.sv, profile mask
     - field 5 masked by the VLAN ID enable
     - fce_nic/spec_profile_hash (tuser check)
   * - P4
     - rtl/packet/inv_edit_rewrite.sv
     - UDP checksum 0 sent as 0x0000
     - fce_nic/spec_checksums
   * - P5
     - rtl/packet/inv_edit_disp.sv
     - push beat left out of the admission need
     - fce_nic/spec_output_fifo
   * - P6
     - rtl/packet/inv_edit_disp.sv
     - admission compare ``<=`` made ``<``
     - fce_nic/spec_output_fifo
   * - P7
     - rtl/packet/inv_edit_disp.sv:262
     - shed threshold 8 made 7
     - edit/fop_overload
   * - R1
     - rtl/packet/inv_excp.sv:94
     - accept tested on the old token count
     - fce_nic/spec_tokens
   * - R2
     - rtl/packet/inv_excp.sv:91
     - token_period 0 acts as 2
     - fce_nic/spec_tokens
   * - R3
     - rtl/packet/inv_excp.sv:102
     - reset fills the bucket to 7
     - excp/reset_fill (survives fce_nic/spec_tokens, as the top cannot see it)
   * - R4
     - rtl/ctrl/inv_ctrl_regs.sv:268
     - a clear wins over a new error
     - fce_nic/spec_error_clear, fce_lookup/spec_register_order
   * - R5
     - rtl/ctrl/inv_ctrl_regs.sv:270, 258
     - DB_REFUSED and EVT_DROPS saturate
     - fce_nic/spec_counter_wrap, fce_lookup/spec_command_fifo and spec_counter_wrap
   * - R6
     - rtl/ctrl/inv_ctrl_counters.sv:79
     - port counters saturate
     - fce_nic/spec_counter_wrap and spec_reset_sweep, fce_lookup/spec_counter_wrap
   * - R7
     - rtl/ctrl/inv_ctrl_seq.sv:111
     - command FIFO full one entry early
     - fce_nic/spec_counter_wrap, fce_lookup/spec_command_fifo
   * - R8
     - rtl/ctrl/inv_age.sv:111
     - AGE_TICK 0 acts as 1
     - fce_nic/spec_error_clear
   * - R9
     - rtl/top/inv_pipe_port.sv:89
     - reservation compare ``>=`` made ``>``
     - fce_lookup/spec_command_fifo (key_ready high at RESERVE 1)
   * - A1
     - rtl/ctrl/inv_age.sv
     - a delete leaves the rule active
     - fce_nic/spec_idle_timers and spec_aging_pass
   * - A2
     - rtl/lookup/inv_tcam_upd.sv:160
     - a BUSY TCAM_WRITE still issues its rule operation
     - fce_nic/spec_idle_timers, with the RTL assertions compiled out
   * - A3
     - rtl/ctrl/inv_age.sv
     - a scan hit clears the reported flag
     - fce_nic/spec_idle_timers (second event)
   * - A4
     - rtl/ctrl/inv_age.sv
     - tick counter kept during a pass
     - fce_nic/spec_aging_pass
   * - A5
     - rtl/ctrl/inv_stats.sv:276
     - side operations ignore the lane slot
     - fce_nic/spec_idle_timers and spec_aging_pass, with the RTL assertions compiled out
   * - A6
     - rtl/ctrl/inv_stats_lane.sv:148
     - high counter word saturates
     - fce_nic/spec_counter_wrap64, fce_lookup/spec_counter_wrap
   * - A7
     - rtl/ctrl/inv_age.sv:254
     - idle count wraps at 65,535
     - fce_lookup/spec_counter_wrap
   * - A8
     - rtl/ctrl/inv_stats.sv:195
     - STATS_READ with clear also clears the hit bit
     - fce_nic/spec_idle_timers, fce_lookup/spec_aging_rules
   * - A9
     - rtl/ctrl/inv_ctrl_seq.sv:251
     - modify commands clear counters and the hit bit
     - fce_lookup/spec_aging_rules
   * - A10
     - rtl/ctrl/inv_age.sv:250
     - read-modify-write forward select made ``1'b0``
     - fce_lookup/spec_age_collision, 14 errors (a modify or insert with
       timeout 1 written in the slot before its rule's visit raises no
       event, and a deleted rule raises one after its completion),
       age/slot_collide, 11 errors at each point (an insert right ahead of
       a visit of its rule is lost), and age/forward_race. It passes every
       other trace test of the lookup variant run on it
   * - A11
     - rtl/lookup/inv_cuckoo_seq.sv:555
     - EXACT_DELETE leaves its rule wait without the age operation's done
     - not caught (text above): spec_age_collision, spec_aging_rules,
       spec_drain_read, delete_in_flight and age_rules pass, and the log of
       spec_age_collision equals that of the unchanged tree cycle for cycle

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
reason is missing. A missing data file or reset snapshot of a passing test,
a data line that does not parse, or a missing cover point table is also a
failure.

Every test also writes the counts it has reached at its first reset to a
second file (<test>.reset.dat). A module bound from dv/cover into the unit
under test of every testbench writes it on the falling clock edge after the
first rising edge at which the unit is in reset, when every control register
holds its reset value. A test whose unit is never in reset at a rising
clock edge ends with an error. For an excluded line or arm, only a count
that grew after that snapshot means a test reached it. A hit before it
comes from the random start state, and the report names the exclusion
without failing. The line and branch figures keep the hits before reset,
because Verilator 5.052 counts an ``always_comb`` block that holds only
assignments once, when the model settles at time zero, however often it is
evaluated later. The report also gives both figures counted from the first
reset only, for information.

The parser's RTL cover point ``pending_cut`` (a header held as pending
until the extraction and found cut there) is not in the table. Under the
stream rules a frame of up to 192 bytes has ended by stage 6, so a pending
header is decided before the last stage, and only input with beats later
than the stream rules allow reaches it.

The default arms of the state machines of the ternary update, the cuckoo
sequencer and the command sequencer are excluded because each state
register is reset and is only ever assigned named states. A random start
state can still select such an arm at time zero (the cuckoo sequencer's arm
at some start seeds of the top-level testbenches), before reset reaches the
register.

The check also requires every cover point below to be hit at least once.
The points named in the RTL are ``INV_COVER`` properties of the unit. The
others are bound into the unit from dv/cover and read its ports only.

=================  ===========================  ===================================
Unit               Cover point                  Hit when
=================  ===========================  ===================================
inv_key_arb        key_discarded                A queued key is discarded (RTL).
inv_key_arb        key_bypassed                 A key is granted past an empty
                                                queue (RTL).
inv_key_arb        keys_both_ports              Both ports offer a key in one cycle.
inv_ingress        l4_ports_in_second_beat      An IPv4 header with options puts
                                                the TCP or UDP ports past byte 63.
inv_edit_disp      result_backlog               Four or more results wait for
                                                their frames (RTL).
inv_edit_disp      stale_discard                A stale result is discarded (RTL).
inv_edit_disp      ttl_expired                  A frame with TTL 1 and a TTL
                                                decrement is dropped.
inv_cuckoo         insert_relocated             An insert completes after moving
                                                at least one rule.
inv_cuckoo         insert_full_stash            An insert fails FULL with a full
                                                stash.
inv_drain          drain_wait                   A rule change waits for the keys
                                                in flight.
inv_stats          hit_back_to_back             One rule is counted on two
                                                cycles in a row.
inv_excp           token_refused                A record is refused for lack of
                                                tokens or room.
inv_ctrl_seq       cmd_fifo_full                The command FIFO is full.
inv_parse_step     step_waits                   A live parse passes a stage without
                                                a step (RTL).
inv_parse_step     no_match_ends                A step matches no transition (RTL).
inv_parse_step     later_entry_wins             A later transition matches while
                                                entry 0 does not (RTL).
inv_parse_step     window_before_frame          A header ends past both the window
                                                and the frame (RTL).
inv_parser         tunnel_key                   A key is taken after a tunnel
                                                header (RTL).
inv_parser         ipv6_key                     A key has an IPv6 header.
inv_parser         ipv6_udp_key                 A key has IPv6 and UDP.
inv_parser         ipv6_fragment_key            A key has an IPv6 fragment header.
inv_parser         icmpv6_key                   A key has ICMPv6.
inv_parser         tunnel_inner_ipv6            A tunneled key has an inner IPv6
                                                header.
inv_parser         tunnel_outer_tags            A tunneled frame has two outer
                                                tags.
inv_parser         parse_incomplete             A key has parse_incomplete.
inv_parser         parse_malformed              A key has header_malformed.
inv_parser         user_flags_key               A key has a user flag.
inv_parser         both_copies_busy             Frames of both graph copies are in
                                                the stages.
inv_parse_graph    graph_commit                 A commit is taken.
inv_parse_graph    graph_second_commit_refused  A second commit gets SLVERR.
inv_parse_graph    graph_table_write_refused    A graph write during a commit gets
                                                SLVERR.
inv_parse_graph    graph_flip_port0_busy        The copy flips with a frame of port
                                                0 in the stages.
inv_parse_graph    graph_flip_port1_busy        The copy flips with a frame of port
                                                1 in the stages.
inv_parse_graph    graph_flip_idle              The copy flips with both ports
                                                idle.
inv_parse_graph    graph_done_cleared           GRAPH_STATUS.done is cleared.
inv_parse_graph    graph_clear_meets_done       A clear of done meets a completion.
=================  ===========================  ===================================
