-F ../common/asap7_macros.f
../ram/ram_check.sv
tb_ram_asap7.sv
