-F ../common/asap7_macros.f
../fifo/tb_fifo.sv
tb_fifo_asap7.sv
