# =============================================================================
# relocation.sby : installed exact keys are never dropped from lookup
# =============================================================================
# Run from this folder. Two banks, the shipped 4-way buckets and 8-entry
# stash. Keys vary in their low bits only (KEY_BITS of the harness).
#
# reset        Bounded proof from reset and empty tables, depth 30, at 16
#              entries a bank and KEY_BITS 16, with the kick search in place.
# image        Bounded proof, depth 59, from any reachable table image with
#              the engine idle, at 32 entries a bank (the fewest that hold a
#              four-move path), KEY_BITS 6 and zero seeds. The kick search is
#              cut out and replaced by any valid path or a failure. Every
#              lookup of the tracked key is checked.
# idle         As image without keys, depth 51. Asserts the image conditions
#              whenever the engine is idle again.
# reach_moves  The tracked key is moved along a four-move path and looked up
#              during the moves. Expects its assertion to fail.
# reach_stash  An insert goes to the stash while the tracked key is
#              installed. Expects its assertion to fail.
#
# Only reset is in tasks.txt. image and idle do not finish within the time
# of a CI task on this machine, and the reach tasks only support them.
#
# The cut tasks tie three fields of the engine's write-data register to zero:
# the key bits at and above KEY_BITS, rule ID bits 17 to 4 and the priority.
# Every table and stash write takes its data from that register, which the
# engine loads before each write from rows it has read, the probed key and
# the command, so the tie removes only bits that are zero, or never compared,
# in every reachable state. Yosys then drops the same bits from the tables,
# stash, captures and key pipeline. Undriven wires are made free before the
# full optimization, which would otherwise fold the tracked key to a constant.
# The idle engine's control registers start at their idle values by initial
# value rather than by assumption, so the first cycles fold away.

[tasks]
reset
image cut
idle cut
reach_moves cut reach
reach_stash cut reach

[options]
mode bmc
reset: depth 30
image: depth 59
idle: depth 51
reach_moves: depth 50
reach_moves: expect fail
reach_stash: depth 24
reach_stash: expect fail

[engines]
abc bmc3

[script]
reset: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=16 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
image: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G FREE_START=1 -G CUT_SEARCH=1 -G FIXED_SEED=1 -G KEY_BITS=6 -G IDLE_CHECK=0 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
idle: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G FREE_START=1 -G CUT_SEARCH=1 -G FIXED_SEED=1 -G KEY_BITS=6 -G NO_KEYS=1 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
reach_moves: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G FREE_START=1 -G CUT_SEARCH=1 -G FIXED_SEED=1 -G KEY_BITS=6 -G REACH=1 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
reach_stash: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G FREE_START=1 -G CUT_SEARCH=1 -G FIXED_SEED=1 -G KEY_BITS=6 -G REACH=2 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo.sv inv_exact_issue.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
cut: cutpoint w:u_dut.u_cuckoo.search_read_want w:u_dut.u_cuckoo.search_row_a w:u_dut.u_cuckoo.search_row_b w:u_dut.u_cuckoo.search_level w:u_dut.u_cuckoo.search_pair w:u_dut.u_cuckoo.search_node_valid w:u_dut.u_cuckoo.search_done w:u_dut.u_cuckoo.search_found w:u_dut.u_cuckoo.search_len w:u_dut.u_cuckoo.search_half w:u_dut.u_cuckoo.search_bucket w:u_dut.u_cuckoo.search_way
prep -top cuckoo_formal_top
memory_map
opt -fast
cut: connect -unset u_dut.u_cuckoo.wdata_q[289:40]
cut: connect -set u_dut.u_cuckoo.wdata_q[289:40] 250'b0
cut: connect -unset u_dut.u_cuckoo.wdata_q[33:20]
cut: connect -set u_dut.u_cuckoo.wdata_q[33:20] 14'b0
cut: connect -unset u_dut.u_cuckoo.wdata_q[15:0]
cut: connect -set u_dut.u_cuckoo.wdata_q[15:0] 16'b0
cut: connect -unset u_dut.u_cuckoo.wdata_q[580:331]
cut: connect -set u_dut.u_cuckoo.wdata_q[580:331] 250'b0
cut: connect -unset u_dut.u_cuckoo.wdata_q[324:311]
cut: connect -set u_dut.u_cuckoo.wdata_q[324:311] 14'b0
cut: connect -unset u_dut.u_cuckoo.wdata_q[306:291]
cut: connect -set u_dut.u_cuckoo.wdata_q[306:291] 16'b0
cut: connect -unset u_dut.u_cuckoo.wdata_q[871:622]
cut: connect -set u_dut.u_cuckoo.wdata_q[871:622] 250'b0
cut: connect -unset u_dut.u_cuckoo.wdata_q[615:602]
cut: connect -set u_dut.u_cuckoo.wdata_q[615:602] 14'b0
cut: connect -unset u_dut.u_cuckoo.wdata_q[597:582]
cut: connect -set u_dut.u_cuckoo.wdata_q[597:582] 16'b0
cut: connect -unset u_dut.u_cuckoo.wdata_q[1162:913]
cut: connect -set u_dut.u_cuckoo.wdata_q[1162:913] 250'b0
cut: connect -unset u_dut.u_cuckoo.wdata_q[906:893]
cut: connect -set u_dut.u_cuckoo.wdata_q[906:893] 14'b0
cut: connect -unset u_dut.u_cuckoo.wdata_q[888:873]
cut: connect -set u_dut.u_cuckoo.wdata_q[888:873] 16'b0
cut: setundef -undriven -anyseq
cut: wreduce
cut: opt -full
cut: setattr -set init 4'b0000 w:u_dut.u_cuckoo.state_q
cut: setattr -set init 1'b0 w:u_dut.u_cuckoo.req_q w:u_dut.u_cuckoo.rule_valid_q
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
../../rtl/lookup/inv_cuckoo.sv
../../rtl/lookup/inv_exact_issue.sv
../../rtl/lookup/inv_exact_path.sv
../../dv/tb/exact_path/relocation_check.sv
cuckoo_formal_top.sv
