-F ../../../rtl/common/common.f
ram_check.sv
tb_ram.sv
