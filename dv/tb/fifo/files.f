-F ../../../rtl/common/common.f
../common/inv_tb_pkg.sv
tb_fifo.sv
