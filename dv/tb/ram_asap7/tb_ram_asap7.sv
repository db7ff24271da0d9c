// =============================================================================
// tb_ram_asap7.sv : RAM wrapper test on the ASAP7 macro tiles
// =============================================================================

`timescale 1ns / 1ps

// The RAM test as it is, built with INV_ASAP7 so that every shape above the
// flop limit sits on the macro tiles.
module tb_ram_asap7;

  tb_ram u_test ();

endmodule
