-F ../../../rtl/common/common.f
-F ../../../rtl/packet/ingress.f
../common/inv_tb_pkg.sv
tb_parse_step.sv
