-F ../../../rtl/common/common.f
../common/inv_tb_pkg.sv
ram_check.sv
tb_ram.sv
