# =============================================================================
# stats.sby : counter lane proof, no increment is lost
# =============================================================================
# Run from this folder. RULE_IDS = 2 and 4-bit counters keep both halves of
# the add and every forwarding case within reach of the bound.

[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -G RULE_IDS=2 -G COUNT_W=4 --top inv_stats_fv inv_pkg.sv inv_ram_sp.sv inv_stats_lane.sv inv_stats_fv.sv
prep -top inv_stats_fv

[files]
../../rtl/pkg/inv_pkg.sv
../../rtl/common/inv_ram_sp.sv
../../rtl/common/inv_assert.svh
../../rtl/ctrl/inv_stats_lane.sv
inv_stats_fv.sv
