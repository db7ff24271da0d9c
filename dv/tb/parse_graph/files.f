-F ../../../rtl/common/common.f
../../../rtl/ctrl/inv_ctrl_axil.sv
../../../rtl/packet/inv_parse_pkg.sv
../../../rtl/packet/inv_parse_graph.sv
+incdir+../common
../common/inv_tb_pkg.sv
tb_parse_graph.sv
