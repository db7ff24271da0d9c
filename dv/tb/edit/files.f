-F ../../../rtl/common/common.f
-F ../../../rtl/packet/egress.f
+incdir+../common
../common/inv_tb_pkg.sv
tb_edit.sv
