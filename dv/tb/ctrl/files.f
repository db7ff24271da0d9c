-F ../../../rtl/common/common.f
-F ../../../rtl/ctrl/ctrl.f
tb_ctrl.sv
