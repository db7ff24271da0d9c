-F ../../../rtl/common/common.f
tb_fifo.sv
