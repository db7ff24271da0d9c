// =============================================================================
// inv_tcam_prio.sv : pipelined priority tree over the ternary slots
// =============================================================================

`include "inv_assert.svh"

// Two compare levels per stage from the leaves up. Stages left over at the
// smaller sizes are plain registers, so the tree latency is STAGES at every
// size.
module inv_tcam_prio #(
    parameter  int unsigned ENTRIES = 512,
    parameter  int unsigned STAGES  = 6,
    localparam int unsigned PRIO_W  = inv_pkg::PRIO_W,
    localparam int unsigned IDX_W   = inv_pkg::clog2_min1(ENTRIES),
    localparam int unsigned LEVELS  = $clog2(ENTRIES)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic [ENTRIES-1:0]             found_i,
    input  logic [ENTRIES-1:0][PRIO_W-1:0] prio_i,
    output logic                           valid_o,
    output logic                           found_o,
    output logic [ PRIO_W-1:0]             prio_o,
    output logic [  IDX_W-1:0]             slot_o
);

  localparam int unsigned LEVELS_PER_STAGE = 2;

  // ---------------------------------------------------------------------------
  // Leaf slot numbers
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0][IDX_W-1:0] leaf_slot;

  for (genvar slot = 0; slot < ENTRIES; slot++) begin : g_leaf
    assign leaf_slot[slot] = IDX_W'(slot);
  end

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int unsigned DONE = (LEVELS_PER_STAGE * stage < LEVELS)
                                 ? LEVELS_PER_STAGE * stage : LEVELS;
    localparam int unsigned STEP = (LEVELS - DONE < LEVELS_PER_STAGE)
                                 ? LEVELS - DONE : LEVELS_PER_STAGE;
    localparam int unsigned IN_NODES = ENTRIES >> DONE;
    localparam int unsigned OUT_NODES = IN_NODES >> STEP;

    logic                             in_valid;
    logic [ IN_NODES-1:0]             in_found;
    logic [ IN_NODES-1:0][PRIO_W-1:0] in_prio;
    logic [ IN_NODES-1:0][ IDX_W-1:0] in_slot;
    logic                             out_valid;
    logic [OUT_NODES-1:0]             out_found;
    logic [OUT_NODES-1:0][PRIO_W-1:0] out_prio;
    logic [OUT_NODES-1:0][ IDX_W-1:0] out_slot;

    if (stage == 0) begin : g_first
      assign in_valid = valid_i;
      assign in_found = found_i;
      assign in_prio  = prio_i;
      assign in_slot  = leaf_slot;
    end else begin : g_next
      assign in_valid = g_stage[stage-1].out_valid;
      assign in_found = g_stage[stage-1].out_found;
      assign in_prio  = g_stage[stage-1].out_prio;
      assign in_slot  = g_stage[stage-1].out_slot;
    end

    inv_tcam_prio_stage #(
        .IN_NODES(IN_NODES),
        .LEVELS  (STEP),
        .IDX_W   (IDX_W)
    ) u_stage (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(in_valid),
        .found_i(in_found),
        .prio_i (in_prio),
        .slot_i (in_slot),
        .valid_o(out_valid),
        .found_o(out_found),
        .prio_o (out_prio),
        .slot_o (out_slot)
    );
  end

  assign valid_o = g_stage[STAGES-1].out_valid;
  assign found_o = g_stage[STAGES-1].out_found[0];
  assign prio_o  = g_stage[STAGES-1].out_prio[0];
  assign slot_o  = g_stage[STAGES-1].out_slot[0];

  `INV_ASSERT_INIT(prio_entries_pow2, (ENTRIES >= 2) && ((1 << LEVELS) == ENTRIES))
  `INV_ASSERT_INIT(prio_tree_fits, LEVELS <= LEVELS_PER_STAGE * STAGES)

endmodule
