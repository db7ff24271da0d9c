// =============================================================================
// inv_tcam_match.sv : ternary key stages, slot state and slice AND
// =============================================================================

`include "inv_assert.svh"

// Update slots travel down the stage markers in place of a key. The valid
// bits and priorities are read by keys, and written by slots, only in the
// first tree stage, and the rule IDs only behind the tree. A narrow key and
// a short tree are for the formal build, every full-key build has TCAM_LAT.
module inv_tcam_match
  import inv_pkg::*;
#(
    parameter  int unsigned ENTRIES     = TCAM_ENTRIES_DEF,
    parameter  int unsigned SLICE_BITS  = TCAM_SLICE_BITS_DEF,
    parameter  int unsigned KEY_BITS    = KEY_W,
    parameter  int unsigned TREE_STAGES = 6,
    localparam int unsigned IDX_W       = clog2_min1(ENTRIES),
    localparam int unsigned SLICES      = KEY_BITS / SLICE_BITS
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic ready_o,

    // search
    input  logic                         key_valid_i,
    input  logic          [KEY_BITS-1:0] key_i,
    output inv_tcam_hit_t                hit_o,

    // slot writes, held by the engine until the slot has passed
    input  logic                        op_valid_i,
    input  inv_opcode_e                 op_code_i,
    input  logic        [    IDX_W-1:0] op_slot_i,
    input  logic                        op_retire_en_i,
    input  logic        [    IDX_W-1:0] op_retire_slot_i,
    input  logic        [   PRIO_W-1:0] op_prio_i,
    input  logic        [RULE_ID_W-1:0] op_rule_i,
    output logic                        op_busy_o,

    // state of the engine's slots
    output logic                 slot_valid_o,
    output logic [RULE_ID_W-1:0] slot_rule_o,
    output logic                 retire_valid_o,
    output logic [RULE_ID_W-1:0] retire_rule_o,

    // slices
    output logic                             search_valid_o,
    output logic [KEY_BITS-1:0]              search_key_o,
    output logic                             next_valid_o,
    output logic [  SLICES-1:0]              next_half_o,
    input  logic                             walk_start_i,
    output logic [ ENTRIES-1:0]              walk_column_o,
    input  logic [  SLICES-1:0]              walk_busy_i,
    output logic                             walk_busy_o,
    input  logic [  SLICES-1:0][ENTRIES-1:0] slice_match_i,

    // priority tree
    output logic                           tree_valid_o,
    output logic [ENTRIES-1:0]             tree_found_o,
    output logic [ENTRIES-1:0][PRIO_W-1:0] tree_prio_o,
    input  logic                           root_valid_i,
    input  logic                           root_found_i,
    input  logic [ PRIO_W-1:0]             root_prio_i,
    input  logic [  IDX_W-1:0]             root_slot_i
);

  // ===========================================================================
  // Stage plan, in cycles after key_i
  // ===========================================================================
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = (SLICES + GROUP - 1) / GROUP;
  localparam int unsigned VALID_STAGE = LOOKUP_STAGE + 2;
  localparam int unsigned RULE_STAGE = VALID_STAGE + TREE_STAGES;

  // ===========================================================================
  // Ready
  // ===========================================================================
  // Every slot is invalid after reset, so the slice RAMs need no sweep.
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign ready_o = ready_q;

  // ===========================================================================
  // Key pipeline
  // ===========================================================================
  logic [ VALID_STAGE:1]               key_valid_q;
  logic [LOOKUP_STAGE:1][KEY_BITS-1:0] key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q <= '0;
    end else begin
      key_valid_q <= {key_valid_q[VALID_STAGE-1:1], key_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    key_q[1] <= key_i;
    for (int unsigned stage = 2; stage <= LOOKUP_STAGE; stage++) begin
      key_q[stage] <= key_q[stage-1];
    end
  end

  assign search_valid_o = key_valid_q[LOOKUP_STAGE];
  assign search_key_o   = key_q[LOOKUP_STAGE];
  assign next_valid_o   = key_valid_q[LOOKUP_STAGE-1];
  assign tree_valid_o   = key_valid_q[VALID_STAGE];

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_next_half
    assign next_half_o[slice] = key_q[LOOKUP_STAGE-1][slice*SLICE_BITS];
  end

  // ===========================================================================
  // Slot markers
  // ===========================================================================
  logic [RULE_STAGE:1] mark_q;
  logic                mark_write;
  logic                mark_modify;
  logic                mark_delete;
  logic                mark_rule;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
    end else begin
      mark_q <= {mark_q[RULE_STAGE-1:1], op_valid_i};
    end
  end

  // the engine holds op_code_i until op_busy_o falls
  assign mark_write  = mark_q[VALID_STAGE] && (op_code_i == CMD_TCAM_WRITE);
  assign mark_modify = mark_q[VALID_STAGE] && (op_code_i == CMD_TCAM_MODIFY);
  assign mark_delete = mark_q[VALID_STAGE] && (op_code_i == CMD_TCAM_DELETE);
  assign mark_rule   = mark_q[RULE_STAGE] && (op_code_i == CMD_TCAM_WRITE);
  assign op_busy_o   = |mark_q;

  // ===========================================================================
  // Slot state
  // ===========================================================================
  logic [ENTRIES-1:0]                valid_q;
  logic [ENTRIES-1:0][   PRIO_W-1:0] prio_q;
  logic [ENTRIES-1:0][RULE_ID_W-1:0] rule_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      if (mark_write && op_retire_en_i) begin
        valid_q[op_retire_slot_i] <= 1'b0;
      end
      if (mark_delete) begin
        valid_q[op_slot_i] <= 1'b0;
      end
      if (mark_write) begin
        valid_q[op_slot_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mark_write || mark_modify) begin
      prio_q[op_slot_i] <= op_prio_i;
    end
    if (mark_rule) begin
      rule_q[op_slot_i] <= op_rule_i;
    end
  end

  assign slot_valid_o   = valid_q[op_slot_i];
  assign slot_rule_o    = rule_q[op_slot_i];
  assign retire_valid_o = valid_q[op_retire_slot_i];
  assign retire_rule_o  = rule_q[op_retire_slot_i];
  assign tree_prio_o    = prio_q;

  // ===========================================================================
  // Column register
  // ===========================================================================
  logic [ENTRIES-1:0] column_q;

  always_ff @(posedge clk_i) begin
    if (walk_start_i) begin
      column_q <= ENTRIES'(1'b1) << op_slot_i;
    end
  end

  assign walk_column_o = column_q;
  assign walk_busy_o   = |walk_busy_i;

  // ===========================================================================
  // Slice AND
  // ===========================================================================
  logic [GROUPS-1:0][ENTRIES-1:0] group_and;
  logic [GROUPS-1:0][ENTRIES-1:0] group_q;

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      group_and[group] = '1;
      for (int unsigned member = 0; member < GROUP; member++) begin
        if (group * GROUP + member < SLICES) begin
          group_and[group] &= slice_match_i[group*GROUP+member];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    group_q <= group_and;
  end

  always_comb begin
    tree_found_o = valid_q;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      tree_found_o &= group_q[group];
    end
  end

  // ===========================================================================
  // Rule ID and hit
  // ===========================================================================
  logic [TSLOT_W-1:0] root_slot_wide;

  always_comb begin
    root_slot_wide            = '0;
    root_slot_wide[IDX_W-1:0] = root_slot_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_o <= '0;
    end else if (root_valid_i && root_found_i) begin
      hit_o.hit     <= 1'b1;
      hit_o.slot    <= root_slot_wide;
      hit_o.rule_id <= rule_q[root_slot_i];
      hit_o.prio    <= root_prio_i;
    end else begin
      hit_o <= '0;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  `INV_ASSERT_INIT(tcam_key_slices, (SLICES * SLICE_BITS == KEY_BITS) && (SLICES >= 1))
  `INV_ASSERT_INIT(tcam_latency, (KEY_BITS != KEY_W) || (RULE_STAGE + 1 == TCAM_LAT))
  `INV_ASSERT_NEVER(tcam_slot_with_key, op_valid_i && key_valid_i)
  `INV_ASSERT_NEVER(tcam_overlapping_slots, op_valid_i && op_busy_o)
  `INV_ASSERT_KNOWN(tcam_key_valid_known, key_valid_i)
  `INV_ASSERT_KNOWN(tcam_op_valid_known, op_valid_i)

endmodule
