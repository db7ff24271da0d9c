+incdir+.
../pkg/inv_pkg.sv
../pkg/inv_reg_pkg.sv
inv_rst_sync.sv
inv_ram_sp.sv
inv_ram_1r1w.sv
inv_fifo.sv
