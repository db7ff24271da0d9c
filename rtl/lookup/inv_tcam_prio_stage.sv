// =============================================================================
// inv_tcam_prio_stage.sv : one registered stage of the priority tree
// =============================================================================

`include "inv_assert.svh"

// Each level halves the candidates. The upper candidate of a pair wins only
// with a strictly higher priority, so ties go to the lower slot.
module inv_tcam_prio_stage #(
    parameter  int unsigned IN_NODES  = 4,
    parameter  int unsigned LEVELS    = 2,
    parameter  int unsigned IDX_W     = 2,
    localparam int unsigned PRIO_W    = inv_pkg::PRIO_W,
    localparam int unsigned OUT_NODES = IN_NODES >> LEVELS
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             valid_i,
    input  logic [ IN_NODES-1:0]             found_i,
    input  logic [ IN_NODES-1:0][PRIO_W-1:0] prio_i,
    input  logic [ IN_NODES-1:0][ IDX_W-1:0] slot_i,
    output logic                             valid_o,
    output logic [OUT_NODES-1:0]             found_o,
    output logic [OUT_NODES-1:0][PRIO_W-1:0] prio_o,
    output logic [OUT_NODES-1:0][ IDX_W-1:0] slot_o
);

  // ---------------------------------------------------------------------------
  // Compare levels
  // ---------------------------------------------------------------------------
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = IN_NODES >> level;

    logic [NODES-1:0]             found;
    logic [NODES-1:0][PRIO_W-1:0] prio;
    logic [NODES-1:0][ IDX_W-1:0] slot;

    if (level == 0) begin : g_leaves
      assign found = found_i;
      assign prio  = prio_i;
      assign slot  = slot_i;
    end else begin : g_pairs
      logic [NODES-1:0] take_upper;

      always_comb begin
        for (int unsigned node = 0; node < NODES; node++) begin
          take_upper[node] = g_level[level-1].found[2*node+1]
                          && (!g_level[level-1].found[2*node]
                              || (g_level[level-1].prio[2*node+1] > g_level[level-1].prio[2*node]));
          found[node] = g_level[level-1].found[2*node] || g_level[level-1].found[2*node+1];
          prio[node]       = take_upper[node] ? g_level[level-1].prio[2*node+1]
                                              : g_level[level-1].prio[2*node];
          slot[node]       = take_upper[node] ? g_level[level-1].slot[2*node+1]
                                              : g_level[level-1].slot[2*node];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    found_o <= g_level[LEVELS].found;
    prio_o  <= g_level[LEVELS].prio;
    slot_o  <= g_level[LEVELS].slot;
  end

  `INV_ASSERT_INIT(prio_stage_nodes, (OUT_NODES >= 1) && ((OUT_NODES << LEVELS) == IN_NODES))
  `INV_ASSERT_KNOWN(prio_stage_valid_known, valid_i)

endmodule
