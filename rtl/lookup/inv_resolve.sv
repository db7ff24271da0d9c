// =============================================================================
// inv_resolve.sv : priority resolve across exact banks and TCAM
// =============================================================================

`include "inv_assert.svh"

// Exact hits arrive TCAM_LAT - EXACT_LAT cycles before the ternary winner, so
// the banks are reduced one tree level per cycle while the TCAM finishes. Ties
// go to the lower bank and then to the exact side.
module inv_resolve
  import inv_pkg::*;
#(
    parameter int unsigned NUM_BANKS = NUM_BANKS_DEF
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  inv_bank_hit_t [NUM_BANKS-1:0] bank_hit_i,
    input  inv_bank_hit_t                 tcam_hit_i,
    output inv_bank_hit_t                 winner_o
);

  localparam int unsigned LEAVES = MAX_BANKS;
  localparam int unsigned LEVELS = $clog2(LEAVES);

  // ===========================================================================
  // Compare
  // ===========================================================================
  function automatic inv_bank_hit_t pick(input inv_bank_hit_t low, input inv_bank_hit_t high);
    if (high.hit && (!low.hit || (high.prio > low.prio))) begin
      return high;
    end
    return low;
  endfunction

  function automatic inv_bank_hit_t clean(input inv_bank_hit_t candidate);
    return candidate.hit ? candidate : '0;
  endfunction

  // ===========================================================================
  // Bank tree, one level per cycle
  // ===========================================================================
  inv_bank_hit_t [LEAVES-1:0] leaf;

  always_comb begin
    leaf = '0;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      leaf[bank] = clean(bank_hit_i[bank]);
    end
  end

  inv_bank_hit_t [LEAVES-1:0] level_q[LEVELS+1];

  always_comb level_q[0] = leaf;

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned WIDTH = LEAVES >> level;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        level_q[level] <= '0;
      end else begin
        level_q[level] <= '0;
        for (int unsigned node = 0; node < WIDTH; node++) begin
          level_q[level][node] <= pick(level_q[level-1][2*node], level_q[level-1][2*node+1]);
        end
      end
    end
  end

  // ===========================================================================
  // Exact against ternary
  // ===========================================================================
  inv_bank_hit_t winner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      winner_q <= '0;
    end else begin
      winner_q <= pick(level_q[LEVELS][0], clean(tcam_hit_i));
    end
  end

  assign winner_o = winner_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_INIT(banks_fit_tree, (NUM_BANKS >= 1) && (NUM_BANKS <= LEAVES))
  `INV_ASSERT_INIT(tree_fills_gap, TCAM_LAT == EXACT_LAT + LEVELS)

  `INV_ASSERT_KNOWN(winner_hit_known, winner_q.hit)
  `INV_ASSERT(miss_is_zero, !winner_q.hit |-> (winner_q == '0))

endmodule
