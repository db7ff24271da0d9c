-F ../../../rtl/common/common.f
-F ../../../rtl/packet/egress.f
tb_edit.sv
