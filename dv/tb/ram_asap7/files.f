-F ../common/asap7_macros.f
../common/inv_tb_pkg.sv
../ram/ram_check.sv
tb_ram_asap7.sv
