-F ../../../rtl/common/common.f
-F ../../../rtl/ctrl/ctrl.f
+incdir+../common
../common/inv_tb_pkg.sv
tb_ctrl.sv
