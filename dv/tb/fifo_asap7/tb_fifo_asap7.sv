// =============================================================================
// tb_fifo_asap7.sv : FIFO wrapper test on the ASAP7 macro tiles
// =============================================================================

`timescale 1ns / 1ps

// The FIFO test as it is, built with INV_ASAP7 so that its RAM FIFO sits on
// the macro tiles.
module tb_fifo_asap7;

  tb_fifo u_test ();

endmodule
