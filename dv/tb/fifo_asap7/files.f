-F ../common/asap7_macros.f
../common/inv_tb_pkg.sv
../fifo/tb_fifo.sv
tb_fifo_asap7.sv
