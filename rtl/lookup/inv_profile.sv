// =============================================================================
// inv_profile.sv : bank mask profiles and key masking
// =============================================================================

`include "inv_assert.svh"

module inv_profile
  import inv_pkg::*;
#(
    parameter int unsigned NUM_BANKS = NUM_BANKS_DEF
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               set_i,
    input  logic         [   BANK_W-1:0]       set_bank_i,
    input  inv_profile_t                       set_profile_i,
    input  inv_key_t                           key_i,
    output inv_key_t     [NUM_BANKS-1:0]       masked_key_o,
    output logic         [NUM_BANKS-1:0][31:0] seed_o
);

  // ===========================================================================
  // Profile registers
  // ===========================================================================
  // Only the seed and the expanded mask are kept, the mask being the register
  // image of the field enables and prefix lengths.
  inv_key_t                       set_mask;
  inv_key_t [NUM_BANKS-1:0]       mask_q;
  logic     [NUM_BANKS-1:0][31:0] seed_q;

  assign set_mask = profile_mask(set_profile_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
      seed_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (set_i && (32'(set_bank_i) == bank)) begin
          mask_q[bank] <= set_mask;
          seed_q[bank] <= set_profile_i.seed;
        end
      end
    end
  end

  assign seed_o = seed_q;

  // ===========================================================================
  // Masked keys
  // ===========================================================================
  inv_key_t [NUM_BANKS-1:0] masked_key_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      masked_key_q[bank] <= key_i & mask_q[bank];
    end
  end

  assign masked_key_o = masked_key_q;

  `INV_ASSERT_INIT(profile_banks_in_range, (NUM_BANKS >= 2) && (NUM_BANKS <= MAX_BANKS))
  `INV_ASSERT(profile_set_bank_in_range, set_i |-> (32'(set_bank_i) < NUM_BANKS))

endmodule
