# Inverness-FCE

Inverness-FCE is the receive-side flow classification and action engine of
a 2x100GbE SmartNIC. It parses every received frame into a 512-bit key of
the OpenFlow 1.0 fields with IPv6-wide addresses, matches it against
cuckoo-hashed exact banks (one per mask profile) and a RAM-sliced ternary
unit, picks the highest-priority rule, rewrites the headers, counts and
ages the rule, and sends misses to the host with their key. One lookup is issued per cycle at 450 MHz.

```
 rx0 ─► inv_ingress ─┐ keys                  ┌─► inv_exact x NUM_BANKS ─┐
 rx1 ─► inv_ingress ─┴─► inv_key_arb ─► inv_profile                     ├─► inv_resolve ─► action RAM
        │ beats                          └─► inv_tcam ──────────────────┘          │ results
        ▼                                                                          ▼
   delay line ──────────────────────────────────────────────► inv_edit (per port) ─► tx0 / tx1
                                                               │        └─► inv_excp ─► exc
                                                               └─► frame ops ─► inv_stats ◄─► inv_age
 AXI4-Lite ─► inv_ctrl ─► command FIFO ─► inv_cuckoo / inv_tcam_upd / action, stats, age updates
```

## Variants

The block ships as two tops, listed below.

| top | use |
|---|---|
| `inv_fce_nic` | two 512-bit AXI4-Stream receive ports, two transmit ports with backpressure, an exception stream and AXI4-Lite control |
| `inv_fce_lookup` | a key and metadata in, a result out, one per cycle, for a switch pipeline; same tables, counters, aging and control, no packet path |

## Features

- 512-bit key with the OpenFlow 1.0 fields, 128-bit addresses (IPv4 in
  IPv4-mapped form), the IPv6 flow label and a tunnel VNI. The nic's
  programmable parser follows a parse graph committed by the host under
  traffic. Its reset graph takes Ethernet with up to two VLAN tags, IPv4
  with options and fragments, TCP, UDP and ICMP, and the IPv6 and VXLAN
  graph of the specification adds IPv6 with extension headers and
  fragments, ICMPv6 and VXLAN with its inner frame.
- 2 to 8 exact banks of 1K to 16K entries, each with its own mask profile,
  two-choice cuckoo hashing on CRC-32C with a per-bank seed, 4-way buckets,
  an 8-entry stash and full-key verify.
- Mask profiles of any field set with address prefixes of 0 to 128 bits.
- 64 to 2,048 ternary entries in 64 8-bit (or 128 4-bit) RAM slices with
  16-bit priorities.
- Insert, delete and modify under full traffic with one commit point per
  command; relocation and ternary column rewrites never hide a rule.
- Header rewrite: VLAN set, push and pop, MAC, IPv4 address, DSCP and L4
  port rewrite, TTL or hop limit decrement, incremental IPv4 and TCP/UDP
  checksums, on IPv4 and IPv6, and on the outer Ethernet header of a
  tunneled frame.
- 64-bit packet and byte counters per rule, idle timeouts with expiry
  events, and exception records under a per-port token bucket.

The specification is doc/interface.rst. doc/design_review.rst holds the
design review, doc/verification.rst the test plan, doc/implementation.rst
the ASAP7 flow and its results, and doc/known_issues.rst what is not yet
met.

## Integration

Each top takes four parameters. The tests run them at the points below,
and the top's defaults are the default point. The ranges and their rules
are in the specification, section 1.2.

| point | NUM_BANKS | BANK_ENTRIES | TCAM_ENTRIES | TCAM_SLICE_BITS |
|---|---|---|---|---|
| min | 2 | 1,024 | 64 | 8 |
| default | 4 | 8,192 | 512 | 8 |
| max | 8 | 16,384 | 2,048 | 8 |
| slice4 | 4 | 8,192 | 512 | 4 |

The block has one clock, `clk_i` at 450 MHz, and one active-low reset,
`rst_ni`, asserted asynchronously and released through a two-stage
synchronizer inside the block (specification, sections 1.3 and 13). The
ports are in section 2 of the specification, and the lookup ports use the
packed types of rtl/pkg/inv_pkg.sv. The register header for drivers is
sw/inv_fce_regs.h.

Each file list (rtl/inv_fce_nic.f, rtl/inv_fce_lookup.f) is read with `-F`,
because its paths are relative to the list. It builds every RAM from the
behavioural models of rtl/common/. For ASAP7, `INV_ASAP7` is defined and
rtl/asap7/*.sv added, which tiles every RAM onto the fakeram and
fakeregfile macros, and a simulation of that build also needs the macro
models of syn/models/. Synthesis defines `SYNTHESIS`, which leaves out the
assertions. Another memory library replaces the bodies of `inv_ram_sp` and
`inv_ram_1r1w`.

## Layout

The repository is laid out as below.

| folder | contents |
|---|---|
| rtl/ | the RTL, with one .f file list per build (rtl/inv_fce_nic.f, rtl/inv_fce_lookup.f) |
| rtl/asap7/ | RAM wrapper tiling onto the ASAP7 fakeram and fakeregfile macros |
| dv/ | reference model, bus-functional models, testbenches, test runner |
| formal/ | SymbiYosys proofs |
| syn/ | elaboration check, synthesis and layout flow, macro simulation models |
| sw/ | register header |
| doc/ | specification and design documents |

## Build and test

The tools are Verilator 5.052, slang 11.0.0, Yosys 0.69, SymbiYosys 0.68
and a C compiler (cc, GCC 12.4.0 from Debian's build-essential), with
Python 3, GNU make and the slang front end of Yosys (yosys-slang). `make
rewrite` runs tshark and the Debian python3-scapy package with the system
Python 3.
The layout flow adds OpenROAD with the OpenROAD flow scripts, found through
`FLOW_HOME`, and the gate-level runs Icarus Verilog 13.0. The test command
is

```
make lint elab test
```

The make targets are listed below.

| target | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang -Weverything on both builds at the minimum, default, maximum and 4-bit slice points; waivers with reasons in lint/ |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop or a driver fault |
| `make test` | every testbench in dv/tb at the minimum and default points, and the maximum-point and 4-bit slice tests of what only those builds have, assertions on, with coverage data |
| `make regress` | every test at every point, the long maximum-point runs at full length (dv/regress.txt lists the tests that only it runs); outside CI |
| `make coverage` | merges the coverage of the last `make test` and fails below 90% of lines or branches or on a missed cover point |
| `make formal` | the SymbiYosys proofs listed in formal/tasks.txt, as many tasks at once as there are CPUs; a job that runs past FORMAL_TIMEOUT (3,600 s) is stopped and fails |
| `make regs` | compiles a C program against the register header (sw/inv_fce_regs.h) and compares every offset, reset value, field and code it prints with the register map and layouts of the specification |
| `make rewrite` | tshark checks the checksums of the frames that edit/scapy delivered, so it runs after `make test` |
| `make mutants` | the deliberate one-line test bugs of dv/mutants.tsv, each on a copy, and the eqy proof of an equivalent one |
| `make synth`, `make pnr` | the OpenROAD flow on ASAP7 (outside CI) |
| `make -C syn synth-max` | the 16 parts whose logic grows with the table sizes, synthesized at the maximum point (outside CI) |
| `make -C syn gls-top` | gate-level reset check of both tops and the nic smoke test on the netlist (outside CI) |
| `make -C syn synth-one RUN=...`, `pnr-one RUN=...`, `report-one RUN=... STAGE=...`, `gls`, `gls-one` | one synthesis or layout run of syn/Makefile, the timing of a layout at one stage, and the routed-netlist testbenches (outside CI) |

.ci/run runs `make lint elab test`, then `make rewrite`, `make regs`,
`make mutants` and `make coverage`, with `make formal` beside them on four
or more CPUs and on its own after `make mutants` on fewer. It installs
scapy, tshark and ccache from Debian's packages. It prints the free space of the
build folder at its start and stops at once when less than 10 GB is free,
and it prints the size of build/ at its end (1.6 GB after a whole run,
because each testbench build keeps only its binary and each mutant only
its logs). A build, test, mutant or proof that fails on a runner error or
runs past its time limit fails the run.

Every run takes its port budgets from syn/constraint.sdc. Each connection
between two units has one arrival time: the driving unit delivers its
output by then and the receiving unit takes it a wire allowance later, and
a hold budget shared by both sides keeps either side from leaving hold
delay to the other, so the sign-offs of two neighbouring runs compose into
one period (implementation document, section 2.2). The outputs that depend
on inputs within the cycle get their connections' times from a table in
that file. The layout figures of the release sections below were made
under earlier budgets that did not compose.

The timing of this README covers 8-bit ternary slices. At 4-bit slices the
slices meet 450 MHz at synthesis at 512 and 2,048 entries, and the match
part is synthesized but not timed (implementation document, section 5.11,
and known issues).

Both variants are far past 40,000 cells (1,185,007 for the nic and 931,521
for the lookup variant at the default point), so make pnr lays them out
unit by unit, each unit or part from its variant's file list with one
configuration (syn/config.mk) and one constraint file (syn/constraint.sdc).
inv_age, inv_stats, inv_exact, inv_cuckoo_fill, inv_tcam_match,
inv_tcam_prio and inv_lookup_action, whose size follows the table
parameters, are laid out at the minimum point, and every other unit and
part at the default point. The parts whose logic grows with the table sizes
are synthesized at the maximum point (`make -C syn synth-max`) but not laid
out there (implementation document, sections 4 and 5.5).

make test leaves out the tests listed in dv/regress.txt, so that CI stays
within its time on a machine of two cores. At the maximum point make test
keeps four top-level tests, the nic line rate, MISS_CFG and custom-graph
tests and the worked example of the lookup variant, so that 8 banks of 16K
entries, 2,048 ternary entries and rule ID bit 17 are built and run in
every landing. Every other maximum-point test, those of the unit
testbenches included, repeats there what the smaller points check and is
in dv/regress.txt. At 4-bit slices they are the random tests of the lookup
variant and of inv_lookup. The ternary unit keeps all its tests at 4-bit
slices, and the nic top keeps its ternary retire test there. make regress
runs every test, and runs the aging, table-fill, insert-load,
hitless-update and statistics-load tests of the maximum point at full
length.

The runner compiles at most one top-level testbench for every 5 GB of the
machine's memory at once (four on 24 GB). The compiler of the nic
testbench peaks at about 2.4 GB, and the rest is left to the simulations
beside it.

`make test TESTS=regex` runs a subset. The regex is searched in
`tb/test/point`, not anchored, so `fce_nic/smoke/min` runs one test at one
point. The test names are in dv/tb/*/tests.txt.

`make regress JOBS=4` was run whole on the release code, on four CPUs
while a layout in placement and global routing, the gate-level runs of the tops and a two-CPU CI run
shared the machine. It passed all 440 tests (36 builds) in 47 minutes 53
seconds, with 2,873 s of scheduled time on its four slots, 7,777 s of test
wall time and a largest resident size of 3.0 GB. The longest tests were
`fce_lookup/reserve_updates/max` (2,158 s),
`fce_lookup/spec_age_collision/max` (613 s) and
`fce_nic/event_overflow/max` (563 s).

## Release

The last marked release is 1.0. The ID register reads 0x494E5610 (block "INV",
major 1, minor 0, specification section 8.3), and sw/inv_fce_regs.h gives
the same version. Every feature above is built. The parser, header
rewrite, ingress checks and exception records are in the nic variant, and
the tables, commands, counters, aging and control in both.

The release runs are listed below. The RTL is the same in every one of
them. `make regress` and `.ci/run` ran on the test code before the
gate-level guards of the nic testbench, which leave the preprocessed
source of every RTL test build unchanged (compared with `verilator -E`).
Until the release 2.0 work began, later changes touched only documents and
the pin placement of the one layout run that needed it.

| run | make target | result |
|---|---|---|
| regression | `make regress JOBS=4` | 440 of 440 tests passed, 47 minutes 53 seconds on four CPUs |
| CI | `.ci/run`, clean clone, empty HOME, two CPUs | passed in 4,907 s: `make lint elab test` 3,737 s (370 tests), mutants 487 s (31 rows), formal 675 s (4 jobs), coverage 99.4% of lines and 98.5% of branches |
| synthesis of both variants, default point | `make synth` | nic 1,185,007 cells, +464.1 ps, lookup 931,521 cells, +764.3 ps, at 450 MHz, slow corner |
| gate-level tops, minimum point | `make -C syn gls-top` | both tops reset from X (217 checks each, ID 0x494E5610), nic netlist smoke test passed (1,772 checks) |
| layout, 28 runs | `make -C syn pnr-one RUN=...` for each run of `make pnr` | all 28 signed off at WC and BC, `inv_cuckoo_slots` in its third attempt with its pins 64 nm apart |
| routed-netlist testbenches | `make -C syn gls`, `make -C syn gls-one` | inv_ingress 43 checks, inv_stats 72 checks |

The checks below are not met, each with its reason in the known issues.

- The CI aim of ten minutes for `make lint elab test` is missed (1,054 s
  on eight CPUs, on earlier test code), while the two-core run stays
  within the project's own limit of 120 minutes.
- `make pnr` has not been run as one command. Each of its steps was run
  on the release RTL by its own target.
- The whole variants are not synthesized at the maximum point. Every part
  whose logic grows with the table sizes is, and meets 450 MHz.
- Eight statements of the specification traces are checked in part and
  one in the nic only through the lookup variant.
- A seed soak at the default point found one testbench fault,
  `fce_lookup/register_map` at seed 2013. The design's result equaled the
  model's there. It is fixed since the release.

## Toward release 2.0

Release 2.0 adds IPv6 and VXLAN keys from a programmable parser. The
512-bit key is built through every unit of both variants, with IPv4
addresses in IPv4-mapped form, profiles of address prefixes up to 128 bits,
64 ternary slices, 16-word key and mask staging registers and a two-beat
exception record header. The nic parses every frame with a programmable
parser of ten stages per port, directed by a parse graph of 32 states and
64 ternary transitions with four TPID values, which the host writes into a
shadow copy and commits under traffic (specification, sections 3.2 to
3.7). After reset the graph is that of release 1.0, so every frame gets the
key of release 1.0. The specification gives the IPv6 and VXLAN graph
(IPv6 with its extension headers, fragments, ICMPv6 and VXLAN on UDP port
4789) for the driver to commit. The editor takes its header offsets from
the parser, edits the traffic class, hop limit and L4 ports of IPv6
frames, and sends a tunneled frame whose action edits its L3 or L4 headers
to the host with its own exception reason. LOOKUP_LATENCY stays at 20
cycles, the key leaves ingress 12 cycles after the first beat, and the
frame latency is 48 cycles. The ID register still reads release 1.0 until
the closing runs of the release are done (known issues).

| quantity | measured | make target (test) |
|---|---|---|
| first rx beat to first tx beat with the parser, sink ready | constant at 48 cycles on both ports, for IPv6 and VXLAN frames at line rate and for every frame of the must-parse list back to back and paced | `make test` (fce_nic/line_rate_v6, fce_nic/must_parse, fce_nic/line_rate) |
| parse step with the L2 step, alone, default point | 34,837 cells, +374.6 ps at 450 MHz, slow corner | `make -C syn synth-one RUN=inv_parse_step:inv_fce_nic.f:default` |
| graph store, editor units, alone, default point | inv_parse_graph 114,619 cells +296.1 ps, inv_edit_rewrite +611.1 ps, inv_edit_disp +483.7 ps at 450 MHz, slow corner; inv_ingress with the ten stages not finished | `make -C syn synth-one RUN=...` (implementation document, section 5.8) |
| units changed by the key, at 450 MHz, slow corner | inv_exact_path +939.5 ps, inv_cuckoo +568.8 ps, inv_tcam_path +1,194.2 ps, inv_ctrl +424.6 ps, inv_excp +468.6 ps at the default point, inv_exact +854.8 ps at the minimum point | `make -C syn synth-one RUN=...` |
| layouts run again on the release 2.0 RTL | six runs signed off at WC and BC (inv_resolve, inv_exact_issue, inv_tcam_upd, inv_profile at the default point, inv_cuckoo_fill and inv_tcam_prio at the minimum point). The other runs were laid out on this RTL only under the composed budgets (next row) | `make -C syn pnr-one RUN=...` (implementation document, section 5.9) |
| layouts under the port budgets that compose | 17 runs signed off at WC and BC: inv_age, inv_cuckoo_fill, inv_stats and inv_tcam_prio at the minimum point, and inv_edit_disp, inv_edit_excq, inv_edit_line, inv_edit_ofifo, inv_exact_issue, inv_key_arb, inv_lookup_cmd, inv_nic_route, inv_pipe_port, inv_profile, inv_resolve, inv_tcam_slice and inv_tcam_upd at the default point. Missed after two attempts: inv_tcam_match (-6.0 ps at best), inv_lookup_action (-109.1 ps) and inv_exact (hold buffers not placed), all at the minimum point. Missed in one attempt: inv_ctrl (-79.6 ps), inv_excp (-66.4 ps), inv_cuckoo_search (-43.4 ps), inv_edit_shift (-17.0 ps) and inv_cuckoo_slots (-37.9 ps after the clock tree, not routed). inv_edit_rewrite and inv_cuckoo_seq are not laid out under them, and inv_ingress is not laid out whole with the parser (known issues) | `make -C syn pnr-one RUN=...` (implementation document, section 5.10) |
| CI, clean clone, empty HOME, eight CPUs | passed in 2,144 s beside one layout for its first 29 minutes: `make lint elab test` 1,769 s (414 tests), mutants 358 s (34 rows), formal 500 s, coverage 98.1% of lines and 98.8% of branches | `.ci/run` |
| CI, clean clone, empty HOME, two CPUs beside layouts | `make lint elab test` 4,573 s (415 tests passed), then in the same clone mutants 1,599 s (34 rows), formal 786 s and coverage 15 s (98.1% of lines, 98.8% of branches), 6,979 s in all, within 120 minutes by 3.7 minutes. Not measured in one go (known issues) | `.ci/run` under `taskset -c 0,1` |
| ternary parts at 4-bit slices, slow corner | inv_tcam_slice +273.3 ps at 512 entries and +246.1 ps at 2,048; inv_tcam_match synthesized (147,504 and 571,609 cells) but not timed, its timing reports stopped without a result in two attempts each | `make -C syn synth-slice4`, `make -C syn report-one STAGE=synth` (implementation document, section 5.11) |
| ternary update under keys on two cycles of three | 794 cycles worst with 8-bit slices, 66 with 4-bit slices, against 1,024 | `make test` (tcam_path/update_time, tcam_path/update_worst) |
| exact bank occupancy at the first FULL, 512-bit keys | 97.3% to 99.3% in the unit | `make test` (exact_path/table_fill) |
| exact insert after a kick search, in the unit | 330 cycles worst against 500, FULL 356 cycles worst | `make test` (exact_path tests) |

## Measured results

The figures of this section were measured on the release 1.0 RTL with
the 256-bit key.

Each figure below names the make target that measured it. The second
column gives each target with its source in the specification.

| quantity | target (source) | measured | make target (test) |
|---|---|---|---|
| first rx beat to first tx beat, sink ready | constant, at most 48 cycles (specification) | 43 cycles on both ports, constant over 3,000 frames per port, with beats back to back and paced at wire speed, and frames hitting rules in every exact bank and in the ternary table | `make test` (fce_nic/line_rate, fce_nic/line_rate_paced) |
| inserts, deletes and modifies under traffic on both ports | each frame classified against the rule set committed at its lookup cycle, and a key under relocation keeps hitting (specification) | every frame equal to the model's for the rules committed at its lookup cycle, with inserts, deletes and modifies into a bank filled to 80% at the minimum point and 40% at the default point, and a ternary rule replaced through a retire slot. The top-level tests do not count how many of those inserts relocate an entry. In the unit, a key looked up on every cycle hits throughout its relocation | `make test` (fce_nic/hitless_update, fce_nic/tcam_retire_hitless, exact_path/relocate_hit), `make regress` at the maximum point |
| ternary update under keys on two cycles of three | within 1,024 cycles (specification) | 786 cycles worst with 8-bit slices when the keys leave one half of every slice only the idle cycle, 403 to 405 when they keep both halves busy; 66 and 45 with 4-bit slices | `make test` (tcam_path/update_worst, tcam_path/update_time) |
| exact bank occupancy at the first FULL | at least 90% (specification) | 97.4% to 99.3% in the unit, 97.7% to 98.3% at the top (default point); 97.4% to 97.8% in all eight banks at the top at the maximum point | `make test` (exact_path/table_fill, fce_lookup/table_fill), `make regress` (fce_lookup/table_fill_all_banks) |
| exact insert at 85% fill, keys on two cycles of three, one insert every 500 cycles | within 500 cycles of the doorbell response, at most two commands queued or executing (specification, section 9.4) | mean 61 and worst 87 cycles from doorbell to completion read at the default point, and the same at the maximum point over all eight banks; no other command outstanding at any doorbell, none refused | `make test` (fce_lookup/insert_load), `make regress` at the maximum point |
| exact insert into a full bank, keys on two cycles of three | FULL within 500 cycles (specification, section 9.4) | in the unit, mean 276.0 to 277.2 and worst 277 to 280 cycles at the minimum, default and maximum points; under random keys mean 273.7 to 274.5, worst 339 to 344 | `make test` (exact_path/full_time) |
| exact insert that needs a kick path or the stash, in the unit | OK within 500 cycles (specification, section 9.4) | every such insert of every exact_path test within the bound; worst 311, 326 and 326 cycles in full_time at the minimum, default and maximum points with keys on two cycles of three, 330 in insert_load (fill to 85% and the timed inserts after it), 374 over all tests (insert_load_random at the minimum point, random keys); every full flag of the kick search equal to the table in every cycle | `make test` (exact_path tests, fill_flag_check) |
| exact insert into a full bank, one every 500 cycles, nic at line rate and lookup at two keys in three cycles | every insert FULL within 500 cycles of its doorbell response, at most two commands queued or executing, no refused doorbell (specification, sections 9.4 and 10.2) | every insert FULL, posted 261 cycles worst (nic) and 286 (lookup) at the minimum, default and maximum points, at most one command outstanding, none refused, table unchanged | `make test` (fce_nic/full_insert, fce_lookup/full_insert), `make regress` at the maximum point |
| header rewrite | output byte for byte as expected, no checksum error reported by tshark (specification) | every scapy case delivered exactly as scapy expects it, and no bad IPv4, TCP or UDP checksum in the delivered frames | `make test` (edit/scapy), `make rewrite` |
| per-port accounting | rule hits plus misses plus drops equal packets in, per port, after every run (specification) | holds after every fce_nic test at every point, with the drops checked by reason against the model | `make test` (every fce_nic test, among them fce_nic/accounting and fce_nic/accounting_paced) |
| worked example of the reference documents, five rules and two packets | packet one resolves to rule three and packet two to rule five (specification) | both as required, in inv_lookup at the minimum and default points and in the lookup variant at the minimum, default and maximum points | `make test` (lookup/worked_example, fce_lookup/worked_example) |
| STATS_READ result | within the read window with a counting lag of 64 cycles (specification, section 11.1) | every read of the fce_nic and fce_lookup tests within its window, longest counting lag 19 cycles at RESERVE = 0 (9 at the default point); in the nic every read answered exactly 64 cycles after a frame completion returned that frame, the earliest store-and-forward frame included, and a read answered in the cycle of a lone frame's completion returned its hit | `make test` (fce_lookup/credit_window, fce_nic/stats_edge and the counter tests) |
| aging pass under full load | 11 x RULE_IDS cycles (specification, section 11.2) | nic at line rate on both ports: 10,720, 187,700 and 754,673 cycles at the minimum, default and maximum points (5.1, 5.6 and 5.7 x RULE_IDS); lookup under keys: 12,661, 199,757 and 798,797 cycles (6.0 x RULE_IDS); the age unit under the worst frame load of the counter unit 10.0 x RULE_IDS at the maximum point | `make test`, `make regress` at the maximum point (fce_nic/stats_under_load, fce_lookup/reserve_updates, age/pass_load) |
| STATS_READ, doorbell response to completion | within 96 cycles (specification, section 11.1) | 35 cycles worst under load at the minimum, default and maximum points (3,502 reads at line rate at the maximum point), and every timed read of these tests is checked against the bound | `make test` (fce_nic/stats_under_load, fce_lookup/accept_rate), `make regress` at the maximum point |
| lookup keys accepted at RESERVE = 3, one hot rule, STATS_READ and aging running | two in every three cycles (specification, section 14.1) | exactly two in three | `make test` (fce_lookup/accept_rate) |
| line and branch coverage of rtl/ | 90% (specification) | 99.4% of 2,820 lines and 98.5% of 1,094 branches, every cover point of the test plan hit; an excluded line counts as reached only when a test reaches it after its first reset | `make coverage` (after `make test`) |
| proofs at small sizes | cuckoo relocation never drops an installed key, counter forwarding never loses an increment, a ternary update is atomic (specification) | every task of `make formal` passes, all bounded. Counters at depth 24, ternary update at depths 38 and 36, installed key at depth 30 from reset, 27 from a kick search and 15 to 24 from each later move of a chain, with the steps of the verification document, section 4.1, argued, not proved. The kick search also reports only valid paths (depth 40), and a failed search has walked every pair (unbounded) | `make formal` |
| mutants | 30 one-line RTL faults, each caught, at most two waived (specification) | 31 rows, because M05 left the table when its line was removed and a later draw added M31 and M32. M06 is proved equivalent by eqy, M20 and M29 survive and are waived with their reasons (dv/mutants_waived.txt), and every other row is killed by its tests | `make mutants` |
| unit synthesis at the slow corner, default point | 2,222 ps period, 450 MHz (specification) | positive setup slack for every unit, among them inv_lookup (808,813 cells) +697.8 ps, inv_exact_path +817.0 ps, inv_tcam_path +1,194.4 ps and inv_cuckoo (79,970 cells) +618.1 ps, all four before the pipelined kick search and the two RTL fixes below. The parts of the pipelined kick engine meet it alone (inv_cuckoo_seq +534.6 ps, inv_cuckoo_search +822.3 ps, inv_cuckoo_slots +600.9 ps) | `make synth SYNTH_RUNS=...`, `make -C syn synth-one` (implementation document, section 5.1) |
| synthesis of both tops at the slow corner, minimum point | 2,222 ps period (specification) | on the release RTL, nic 502,663 cells, 402 macros, +184.5 ps, and lookup 242,767 cells, 252 macros, +713.1 ps | `make -C syn gls-top` (implementation document, section 5.3) |
| synthesis of the whole variants at the slow corner, default point | 2,222 ps period (specification) | on the release RTL, nic 1,185,007 cells, 1,120 macros, +464.1 ps, and lookup 931,521 cells, 977 macros, +764.3 ps, in 37 minutes side by side with a peak of 5.5 GB | `make synth` (implementation document, section 5.3) |
| synthesis of the parts at the slow corner, maximum point | 2,222 ps period (specification) | every part whose logic grows with the table sizes (exact path, command sequencer, kick search and its full flags, slot pipeline, ternary slices, match, priority tree and updater, resolver, action unit, statistics, aging and control) meets it, the smallest slack +122.3 ps in the full flags and the largest part inv_tcam_match with 497,703 cells (+258.5 ps), after two fixes in the RTL, the action RAM write data (-6,813.8 ps, now +1,210.7 ps) and the ternary slice enables (-1,085.5 ps, now +453.6 ps). The whole variants are not synthesized at the maximum point | `make -C syn synth-max`, `make -C syn synth-one` for the two fixed parts (implementation document, sections 5.2 and 5.5) |
| layout at 450 MHz, WC and BC, port delays referred to the unit's own clock pins | every net routed, no DRC, no negative slack (specification) | all 28 runs signed off on the release RTL, every routed database timed again with the reference pin of each check. inv_cuckoo_slots signed off in its third attempt with its pins 64 nm apart (30,527 cells, WC setup +317.7 ps, BC hold +23.0 ps), inv_lookup_action in its sixth (854 hold buffers, WC setup +793.7 ps, BC hold +12.3 ps), inv_ctrl in its third on the release ID value (WC setup +55.4 ps, BC hold +10.6 ps) and inv_excp in its first (WC setup +446.0 ps, BC hold +14.4 ps) (implementation document, section 5.4) | `make -C syn pnr-one RUN=...`, `make -C syn report-one STAGE=final` |
| gate-level tops, minimum point | reset from X with known control outputs, one top-level test (specification) | on the release RTL both tops leave reset known and read the ID value of release 1.0 (217 checks each), and the flattened nic netlist passes the smoke test (1,772 checks, the same as the RTL run) | `make -C syn gls-top` |
| CI run time | about ten minutes for `make lint elab test` and half an hour in all (specification) | on the release code, two CPUs, clean clone and empty HOME: 4,907 s (81.8 minutes) with 3,737 s for `make lint elab test` (370 tests), within the project's own limit of 120 minutes on two cores. On all eight CPUs the last run on the release code took 1,631 s with 1,054 s for `make lint elab test`, so the half-hour aim was met and the ten-minute aim was not (known issues, section 2) | `.ci/run` on a clean clone, on all CPUs and under `taskset -c 0,1` |

The targets not yet met and the known weaknesses are listed in the known
issues.

scapy and tshark, used by the rewrite check, and ccache come from Debian's
packages (python3-scapy, tshark and ccache) and are installed by .ci/run.
