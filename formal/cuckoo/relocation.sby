# =============================================================================
# relocation.sby : installed exact keys are never dropped from lookup
# =============================================================================
# Run from this folder. Two banks, the shipped 4-way buckets and 8-entry
# stash. Keys vary in their low bits only (KEY_BITS of the harness).
#
# reset           Bounded proof from reset and empty tables, depth 30, at 16
#                 entries a bank and KEY_BITS 16, with the kick search in
#                 place. In CI.
# kick            Bounded proof, depth 27, from an insert that waits for the
#                 kick search (both buckets full, key absent) over any
#                 reachable table image, at 32 entries a bank. The search is
#                 cut out and hands over any valid path or a failure. The
#                 bound holds a stash insert and the first move of a
#                 four-move chain up to the overwrite of the moved key's old
#                 copy, and lookups after both. It also checks that the
#                 image at the second move's capture differs from the image
#                 after the handover only in the way written by the first
#                 move. In CI.
# kick_stash      The insert goes to the stash while the tracked key is
#                 installed. Expects its assertion to fail.
# kick_relocated  The tracked key is moved along a four-move path and read
#                 by a lookup after its old copy is overwritten, and the
#                 result is compared. Expects its assertion to fail.
# kick_moves      The four-move insert completes after moving the tracked key
#                 and looking it up. Expects its assertion to fail.
# kick_capture    The second move's capture, where the image is checked.
#                 Expects its assertion to fail.
# chain_early     Bounded proofs from the read of a later move of a chain
# chain_late      (CHAIN_START), at 32 entries a bank: the moves still to
# chain_last      come form a valid path, the source of the move before
# chain_final     sits twice, every other key once, and the slot pipeline
#                 is idle. The one lookup is issued in cycles 0 to 4
#                 (depth 15), 5 to 8 (depth 19) or, from the last move
#                 only, 9 to 10 (depth 21) or 11 to 13 (depth 24). Each
#                 also checks that the image at the next move's capture
#                 differs from the start image only in the written way,
#                 which the kick task checks for the first move. In CI.
# chain_commit    From the last move of a four-move chain the insert
#                 commits and a lookup of the inserted key, issued after
#                 the completion, is compared.
#                 Expects its assertion to fail.
# chain_relocated From the third move of a four-move chain, the old copy of
#                 the tracked key, which the second move copied, is
#                 overwritten and a lookup that reads the table after that
#                 is compared. Expects its assertion to fail.
# chain_capture   The next move's capture, to size the bound. Expects its
#                 assertion to fail.
# chain_done      The completion after the last move, to size the bound.
#                 Expects its assertion to fail.
# idle            From any table image with the engine idle, no keys, depth
#                 51, asserting the image conditions whenever the engine is
#                 idle again. Did not finish in an earlier run.
#
# Reductions of the kick and chain tasks, each argued sound:
#   write data    Key bits at and above KEY_BITS, rule ID bits at and above 1
#                 and the priority of the write-data register are tied to
#                 zero, and the same fields of the open stash entry. Every
#                 table and stash write takes its data from that register,
#                 loaded from rows read, the probed key and the command, and
#                 an insert is only taken with a rule ID below RULE_IDS (2),
#                 so these bits are zero in every reachable state, or for the
#                 priority never compared. Invalid stash entries are never
#                 compared. Yosys then drops the same bits everywhere.
#   stash         Stash entries 1 to 7 hold rules whose keys have bit 511
#                 set. No key of the run has it, so they never match, are
#                 never freed and never written (STASH_OPEN).
#   one bank      Commands and the tracked key use bank 0 only, and the
#                 engine's bank register is tied to 0. Banks share no table
#                 state and the engine serves one command at a time, so a
#                 command to the other bank only delays the next one.
#   seeds         Zero. The CRC is linear, so a seed adds a constant to each
#                 bucket index and only renames the rows of a half.
#   tracked key   Its bits at and above KEY_BITS and its rule ID bits at and
#                 above 1 are tied to zero, as a key or rule outside the
#                 command range is never installed.
#   lookups       One lookup, of the tracked key, at any cycle. A lookup
#                 changes no table or engine state and its result depends
#                 only on the table image of its read cycle.
#   lookup window A chain task allows its one lookup in a window of cycles
#                 only. The windows together cover every cycle up to the
#                 next move's read or, after the last move, up to the
#                 completion.
#   late start    A chain task starts with the slot pipeline idle and the
#                 rule op completed, which a run reaches when grants wait;
#                 the timing reduction maps the earliest run onto it.
#   timing        Slot grants, rule-op completions and the search handover
#                 come as early as the port rules allow. Waits add no table
#                 write, so a run with waits shows its lookups the same
#                 sequence of table images.
#
# The ties leave a constant beside a register output, which yosys resolves
# to the constant with a warning, and the SMT back end then refuses the
# model. The cut tasks therefore report a failure without a trace
# (aigsmt none), and only the abc engines run them.

[tasks]
reset
kick cut mid
kick_stash cut mid reach
kick_relocated cut mid reach
kick_moves cut mid reach
kick_capture cut mid reach
chain_early cut late
chain_late cut late
chain_last cut late
chain_final cut late
chain_commit cut late reach
chain_relocated cut late reach
chain_capture cut late reach
chain_done cut late reach
idle cut

[options]
mode bmc
reset: depth 30
kick: depth 27
kick_stash: depth 16
kick_stash: expect fail
kick_relocated: depth 27
kick_relocated: expect fail
kick_moves: depth 40
kick_moves: expect fail
kick_capture: depth 27
kick_capture: expect fail
chain_early: depth 15
chain_late: depth 19
chain_last: depth 21
chain_final: depth 24
chain_commit: depth 24
chain_commit: expect fail
chain_relocated: depth 19
chain_relocated: expect fail
chain_capture: depth 24
chain_capture: expect fail
chain_done: depth 24
chain_done: expect fail
idle: depth 51
cut: aigsmt none

[engines]
abc bmc3

[script]
reset: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=16 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo_fill.sv inv_cuckoo_seq.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
kick: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G FREE_START=1 -G CUT_SEARCH=1 -G FIXED_SEED=1 -G KEY_BITS=5 -G RULE_IDS=2 -G STASH_OPEN=1 -G ONE_BANK=1 -G TRACKED_ONLY=1 -G ONE_COMMAND=1 -G ONE_LOOKUP=1 -G MID_START=1 -G EAGER=1 -G IDLE_CHECK=0 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo_fill.sv inv_cuckoo_seq.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
kick_stash: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G FREE_START=1 -G CUT_SEARCH=1 -G FIXED_SEED=1 -G KEY_BITS=5 -G RULE_IDS=2 -G STASH_OPEN=1 -G ONE_BANK=1 -G TRACKED_ONLY=1 -G ONE_COMMAND=1 -G ONE_LOOKUP=1 -G MID_START=1 -G EAGER=1 -G REACH=2 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo_fill.sv inv_cuckoo_seq.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
kick_relocated: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G FREE_START=1 -G CUT_SEARCH=1 -G FIXED_SEED=1 -G KEY_BITS=5 -G RULE_IDS=2 -G STASH_OPEN=1 -G ONE_BANK=1 -G TRACKED_ONLY=1 -G ONE_COMMAND=1 -G ONE_LOOKUP=1 -G MID_START=1 -G EAGER=1 -G REACH=3 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo_fill.sv inv_cuckoo_seq.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
kick_moves: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G FREE_START=1 -G CUT_SEARCH=1 -G FIXED_SEED=1 -G KEY_BITS=5 -G RULE_IDS=2 -G STASH_OPEN=1 -G ONE_BANK=1 -G TRACKED_ONLY=1 -G ONE_COMMAND=1 -G ONE_LOOKUP=1 -G MID_START=1 -G EAGER=1 -G REACH=1 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo_fill.sv inv_cuckoo_seq.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
kick_capture: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G FREE_START=1 -G CUT_SEARCH=1 -G FIXED_SEED=1 -G KEY_BITS=5 -G RULE_IDS=2 -G STASH_OPEN=1 -G ONE_BANK=1 -G TRACKED_ONLY=1 -G ONE_COMMAND=1 -G ONE_LOOKUP=1 -G MID_START=1 -G EAGER=1 -G REACH=6 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo_fill.sv inv_cuckoo_seq.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
chain_early: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G FREE_START=1 -G CUT_SEARCH=1 -G FIXED_SEED=1 -G KEY_BITS=5 -G RULE_IDS=2 -G STASH_OPEN=1 -G ONE_BANK=1 -G TRACKED_ONLY=1 -G ONE_COMMAND=1 -G ONE_LOOKUP=1 -G CHAIN_START=1 -G EAGER=1 -G IDLE_CHECK=0 -G LOOKUP_FROM=0 -G LOOKUP_TO=4 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo_fill.sv inv_cuckoo_seq.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
chain_late: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G FREE_START=1 -G CUT_SEARCH=1 -G FIXED_SEED=1 -G KEY_BITS=5 -G RULE_IDS=2 -G STASH_OPEN=1 -G ONE_BANK=1 -G TRACKED_ONLY=1 -G ONE_COMMAND=1 -G ONE_LOOKUP=1 -G CHAIN_START=1 -G EAGER=1 -G IDLE_CHECK=0 -G LOOKUP_FROM=5 -G LOOKUP_TO=8 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo_fill.sv inv_cuckoo_seq.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
chain_last: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G FREE_START=1 -G CUT_SEARCH=1 -G FIXED_SEED=1 -G KEY_BITS=5 -G RULE_IDS=2 -G STASH_OPEN=1 -G ONE_BANK=1 -G TRACKED_ONLY=1 -G ONE_COMMAND=1 -G ONE_LOOKUP=1 -G CHAIN_START=1 -G EAGER=1 -G IDLE_CHECK=0 -G LOOKUP_FROM=9 -G LOOKUP_TO=10 -G LAST_MOVE=1 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo_fill.sv inv_cuckoo_seq.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
chain_final: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G FREE_START=1 -G CUT_SEARCH=1 -G FIXED_SEED=1 -G KEY_BITS=5 -G RULE_IDS=2 -G STASH_OPEN=1 -G ONE_BANK=1 -G TRACKED_ONLY=1 -G ONE_COMMAND=1 -G ONE_LOOKUP=1 -G CHAIN_START=1 -G EAGER=1 -G IDLE_CHECK=0 -G LOOKUP_FROM=11 -G LOOKUP_TO=13 -G LAST_MOVE=1 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo_fill.sv inv_cuckoo_seq.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
chain_commit: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G FREE_START=1 -G CUT_SEARCH=1 -G FIXED_SEED=1 -G KEY_BITS=5 -G RULE_IDS=2 -G STASH_OPEN=1 -G ONE_BANK=1 -G TRACKED_ONLY=1 -G ONE_COMMAND=1 -G ONE_LOOKUP=1 -G CHAIN_START=1 -G EAGER=1 -G LOOKUP_FROM=11 -G LOOKUP_TO=13 -G LAST_MOVE=1 -G REACH=4 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo_fill.sv inv_cuckoo_seq.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
chain_relocated: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G FREE_START=1 -G CUT_SEARCH=1 -G FIXED_SEED=1 -G KEY_BITS=5 -G RULE_IDS=2 -G STASH_OPEN=1 -G ONE_BANK=1 -G TRACKED_ONLY=1 -G ONE_COMMAND=1 -G ONE_LOOKUP=1 -G CHAIN_START=1 -G EAGER=1 -G LOOKUP_FROM=5 -G LOOKUP_TO=8 -G REACH=5 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo_fill.sv inv_cuckoo_seq.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
chain_capture: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G FREE_START=1 -G CUT_SEARCH=1 -G FIXED_SEED=1 -G KEY_BITS=5 -G RULE_IDS=2 -G STASH_OPEN=1 -G ONE_BANK=1 -G TRACKED_ONLY=1 -G ONE_COMMAND=1 -G ONE_LOOKUP=1 -G CHAIN_START=1 -G EAGER=1 -G REACH=6 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo_fill.sv inv_cuckoo_seq.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
chain_done: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G FREE_START=1 -G CUT_SEARCH=1 -G FIXED_SEED=1 -G KEY_BITS=5 -G RULE_IDS=2 -G STASH_OPEN=1 -G ONE_BANK=1 -G TRACKED_ONLY=1 -G ONE_COMMAND=1 -G ONE_LOOKUP=1 -G CHAIN_START=1 -G EAGER=1 -G REACH=7 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo_fill.sv inv_cuckoo_seq.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
idle: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G FREE_START=1 -G CUT_SEARCH=1 -G FIXED_SEED=1 -G KEY_BITS=6 -G NO_KEYS=1 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo_fill.sv inv_cuckoo_seq.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
cut: cutpoint w:u_dut.u_cuckoo.search_read_want w:u_dut.u_cuckoo.search_row_a w:u_dut.u_cuckoo.search_row_b w:u_dut.u_cuckoo.search_level w:u_dut.u_cuckoo.search_pair w:u_dut.u_cuckoo.search_node_valid w:u_dut.u_cuckoo.search_done w:u_dut.u_cuckoo.search_found w:u_dut.u_cuckoo.search_len w:u_dut.u_cuckoo.search_half w:u_dut.u_cuckoo.search_bucket w:u_dut.u_cuckoo.search_way
prep -top cuckoo_formal_top
memory_map
opt -fast
mid: tcl ties.tcl 5 1 u_dut.u_cuckoo.u_seq 1 1
late: tcl ties.tcl 5 1 u_dut.u_cuckoo.u_seq 1 1
idle: tcl ties.tcl 6 4 u_dut.u_cuckoo.u_seq 8 0
cut: setundef -undriven -anyseq
cut: wreduce
cut: opt -full
cut: setattr -set init 4'b0000 w:u_dut.u_cuckoo.u_seq.state_q
mid: setattr -set init 4'b0101 w:u_dut.u_cuckoo.u_seq.state_q
late: setattr -set init 4'b0110 w:u_dut.u_cuckoo.u_seq.state_q
cut: setattr -set init 1'b0 w:u_dut.u_cuckoo.u_seq.req_q w:u_dut.u_cuckoo.u_seq.rule_valid_q
late: setattr -set init 1'b1 w:u_dut.u_cuckoo.u_seq.req_q
cut: setattr -set init 162'b0 w:u_dut.u_cuckoo.u_slots.slot_q
cut: setattr -set init 1'b0 w:u_dut.u_cuckoo.u_slots.cap_valid_q
cut: setattr -set init 1'b0 w:u_dut.g_bank?0?.u_exact.sweep_q w:u_dut.g_bank?1?.u_exact.sweep_q
cut: setattr -set init 9'b0 w:u_check.expect_q
reach: select -assert-count 1 t:$check a:src=*relocation_check* %i
reach: chformal -assert -remove a:src=*relocation_check*

[files]
../../rtl/pkg/inv_pkg.sv
../../rtl/common/inv_assert.svh
../../rtl/common/inv_ram_sp.sv
../../rtl/lookup/inv_profile.sv
../../rtl/lookup/inv_exact.sv
../../rtl/lookup/inv_cuckoo_search.sv
../../rtl/lookup/inv_cuckoo_slots.sv
../../rtl/lookup/inv_cuckoo_fill.sv
../../rtl/lookup/inv_cuckoo_seq.sv
../../rtl/lookup/inv_cuckoo.sv
../../rtl/lookup/inv_exact_issue.sv
../../rtl/lookup/inv_exact_path.sv
../../dv/tb/exact_path/relocation_check.sv
cuckoo_formal_top.sv
ties.tcl
