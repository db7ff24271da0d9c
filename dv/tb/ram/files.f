-F ../../../rtl/common/common.f
tb_ram.sv
