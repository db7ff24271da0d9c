-F ../../../rtl/common/common.f
-F ../../../rtl/packet/ingress.f
tb_ingress.sv
