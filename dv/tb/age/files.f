-F ../../../rtl/common/common.f
-F ../../../rtl/ctrl/ctrl.f
tb_age.sv
