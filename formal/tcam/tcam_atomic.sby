# Bounded proofs from reset: 2 entries, 2-bit slices of a 4-bit key, one tree stage; depth 38 for the writes task and 36 for the general task, 36 being where the cover task first sees keys on both sides of a retiring write's commit.
[tasks]
writes
general
cover

[options]
writes: mode bmc
writes: depth 38
general: mode bmc
general: depth 36
cover: mode cover
cover: depth 40

[engines]
writes: abc bmc3
general: abc bmc3
cover: smtbmc yices

[script]
writes: read_slang -D FORMAL -D SYNTHESIS -G ENTRIES=2 -G SLICE_BITS=2 -G KEY_BITS=4 -G RULE_IDS=4 -G WRITES_ONLY=1 --top tcam_formal_top inv_pkg.sv inv_ram_sp.sv inv_tcam_prio_stage.sv inv_tcam_prio.sv inv_tcam_slice.sv inv_tcam_match.sv inv_tcam.sv inv_tcam_upd.sv tcam_atomic_check.sv tcam_formal_top.sv
general: read_slang -D FORMAL -D SYNTHESIS -G ENTRIES=2 -G SLICE_BITS=2 -G KEY_BITS=4 -G RULE_IDS=4 --top tcam_formal_top inv_pkg.sv inv_ram_sp.sv inv_tcam_prio_stage.sv inv_tcam_prio.sv inv_tcam_slice.sv inv_tcam_match.sv inv_tcam.sv inv_tcam_upd.sv tcam_atomic_check.sv tcam_formal_top.sv
cover: read_slang -D FORMAL -D SYNTHESIS -G ENTRIES=2 -G SLICE_BITS=2 -G KEY_BITS=4 -G RULE_IDS=4 --top tcam_formal_top inv_pkg.sv inv_ram_sp.sv inv_tcam_prio_stage.sv inv_tcam_prio.sv inv_tcam_slice.sv inv_tcam_match.sv inv_tcam.sv inv_tcam_upd.sv tcam_atomic_check.sv tcam_formal_top.sv
prep -top tcam_formal_top
memory_map
opt -fast

[files]
../../rtl/pkg/inv_pkg.sv
../../rtl/common/inv_assert.svh
../../rtl/common/inv_ram_sp.sv
../../rtl/lookup/inv_tcam_prio_stage.sv
../../rtl/lookup/inv_tcam_prio.sv
../../rtl/lookup/inv_tcam_slice.sv
../../rtl/lookup/inv_tcam_match.sv
../../rtl/lookup/inv_tcam.sv
../../rtl/lookup/inv_tcam_upd.sv
tcam_atomic_check.sv
tcam_formal_top.sv
