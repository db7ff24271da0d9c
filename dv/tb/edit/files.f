-F ../../../rtl/common/common.f
../../../rtl/packet/inv_parse_pkg.sv
-F ../../../rtl/packet/egress.f
+incdir+../common
../common/inv_tb_pkg.sv
tb_edit.sv
