// =============================================================================
// inv_exact_issue.sv : probe key select and bank ready
// =============================================================================

`include "inv_assert.svh"

module inv_exact_issue
  import inv_pkg::*;
#(
    parameter int unsigned NUM_BANKS = NUM_BANKS_DEF
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     key_valid_i,
    input  inv_key_t                 key_i,
    input  inv_key_t                 cmd_key_i,
    input  logic     [NUM_BANKS-1:0] bank_ready_i,
    output inv_key_t                 profile_key_o,
    output logic                     lookup_o,
    output logic                     ready_o
);

  // A granted slot has no key, so the engine's probe key takes the key input
  // in that cycle.
  assign profile_key_o = key_valid_i ? key_i : cmd_key_i;

  // stage 1 of the lookup
  logic lookup_s1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_s1_q <= 1'b0;
    end else begin
      lookup_s1_q <= key_valid_i;
    end
  end

  assign lookup_o = lookup_s1_q;
  assign ready_o  = &bank_ready_i;

endmodule
