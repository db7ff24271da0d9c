# =============================================================================
# relocation.sby : installed exact keys are never dropped from lookup
# =============================================================================
# Run from this folder. Two banks of 16 entries (two buckets per half), the
# shipped 4-way buckets and 8-entry stash. Keys vary in their low 16 bits
# only (KEY_BITS of the harness), to keep the hash logic small.
#
# reset  Bounded proof from reset and empty tables, depth 30.
# table  Bounded proof from any reachable table image with the engine idle,
#        depth 30, asserting the image conditions again at every idle cycle.
#        It has not completed a run yet and is not listed in tasks.txt.
#        A command is covered from every reachable idle state when the depth
#        exceeds the command plus the 9-cycle lookup. With immediate grants
#        an insert into a free way, a delete and a modify finish their table
#        writes within 14 cycles of acceptance, and waits for a slot or a
#        rule op change no table state, so any sequence of them is covered. An insert that
#        searches for a kick path is not: at this size the search reads 84
#        bucket pairs and steps over 256 more before it gives up, some 500
#        cycles, so kick chains and stash moves are left to simulation.

[tasks]
reset
table

[options]
mode bmc
depth 30

[engines]
abc bmc3

[script]
reset: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=16 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
table: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=16 -G FREE_START=1 --top cuckoo_formal_top inv_pkg.sv inv_ram_sp.sv inv_profile.sv inv_exact.sv inv_cuckoo_search.sv inv_cuckoo_slots.sv inv_cuckoo.sv inv_exact_path.sv relocation_check.sv cuckoo_formal_top.sv
prep -top cuckoo_formal_top
memory_map
opt -fast

[files]
../../rtl/pkg/inv_pkg.sv
../../rtl/common/inv_assert.svh
../../rtl/common/inv_ram_sp.sv
../../rtl/lookup/inv_profile.sv
../../rtl/lookup/inv_exact.sv
../../rtl/lookup/inv_cuckoo_search.sv
../../rtl/lookup/inv_cuckoo_slots.sv
../../rtl/lookup/inv_cuckoo.sv
../../rtl/lookup/inv_exact_path.sv
../../dv/tb/exact_path/relocation_check.sv
cuckoo_formal_top.sv
