# =============================================================================
# m06.eqy : key arbiter against its M06 mutant
# =============================================================================
# Run from a folder holding gold/rtl (the tree as shipped) and gate/rtl (the
# same tree with the M06 line applied), as scripts/mutants.py prepares it.

[gold]
read_slang -D SYNTHESIS -I gold/rtl/common --top inv_key_arb gold/rtl/pkg/inv_pkg.sv gold/rtl/common/inv_fifo.sv gold/rtl/packet/inv_key_arb.sv
prep -top inv_key_arb
memory_map
opt -fast

[gate]
read_slang -D SYNTHESIS -I gate/rtl/common --top inv_key_arb gate/rtl/pkg/inv_pkg.sv gate/rtl/common/inv_fifo.sv gate/rtl/packet/inv_key_arb.sv
prep -top inv_key_arb
memory_map
opt -fast

[strategy sat]
use sat
depth 10
