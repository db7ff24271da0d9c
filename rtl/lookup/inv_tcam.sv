// =============================================================================
// inv_tcam.sv : ternary search over sliced match-vector RAMs
// =============================================================================

`include "inv_assert.svh"

module inv_tcam
  import inv_pkg::*;
#(
    parameter  int unsigned ENTRIES     = TCAM_ENTRIES_DEF,
    parameter  int unsigned SLICE_BITS  = TCAM_SLICE_BITS_DEF,
    parameter  int unsigned KEY_BITS    = KEY_W,
    parameter  int unsigned TREE_STAGES = 6,
    localparam int unsigned IDX_W       = clog2_min1(ENTRIES)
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

    // column rewrite of op_slot_i
    input  logic                walk_start_i,
    input  logic [KEY_BITS-1:0] walk_value_i,
    input  logic [KEY_BITS-1:0] walk_mask_i,
    output logic                walk_busy_o
);

  localparam int unsigned SLICES = KEY_BITS / SLICE_BITS;

  // ===========================================================================
  // Key stages, slot state and slice AND
  // ===========================================================================
  logic                             search_valid;
  logic [KEY_BITS-1:0]              search_key;
  logic                             next_valid;
  logic [  SLICES-1:0]              next_half;
  logic [ ENTRIES-1:0]              column;
  logic [  SLICES-1:0][ENTRIES-1:0] slice_match;
  logic [  SLICES-1:0]              slice_busy;
  logic                             tree_valid;
  logic [ ENTRIES-1:0]              tree_found;
  logic [ ENTRIES-1:0][ PRIO_W-1:0] tree_prio;
  logic                             root_valid;
  logic                             root_found;
  logic [  PRIO_W-1:0]              root_prio;
  logic [   IDX_W-1:0]              root_slot;

  inv_tcam_match #(
      .ENTRIES    (ENTRIES),
      .SLICE_BITS (SLICE_BITS),
      .KEY_BITS   (KEY_BITS),
      .TREE_STAGES(TREE_STAGES)
  ) u_match (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_o         (ready_o),
      .key_valid_i     (key_valid_i),
      .key_i           (key_i),
      .hit_o           (hit_o),
      .op_valid_i      (op_valid_i),
      .op_code_i       (op_code_i),
      .op_slot_i       (op_slot_i),
      .op_retire_en_i  (op_retire_en_i),
      .op_retire_slot_i(op_retire_slot_i),
      .op_prio_i       (op_prio_i),
      .op_rule_i       (op_rule_i),
      .op_busy_o       (op_busy_o),
      .slot_valid_o    (slot_valid_o),
      .slot_rule_o     (slot_rule_o),
      .retire_valid_o  (retire_valid_o),
      .retire_rule_o   (retire_rule_o),
      .search_valid_o  (search_valid),
      .search_key_o    (search_key),
      .next_valid_o    (next_valid),
      .next_half_o     (next_half),
      .walk_start_i    (walk_start_i),
      .walk_column_o   (column),
      .walk_busy_i     (slice_busy),
      .walk_busy_o     (walk_busy_o),
      .slice_match_i   (slice_match),
      .tree_valid_o    (tree_valid),
      .tree_found_o    (tree_found),
      .tree_prio_o     (tree_prio),
      .root_valid_i    (root_valid),
      .root_found_i    (root_found),
      .root_prio_i     (root_prio),
      .root_slot_i     (root_slot)
  );

  // ===========================================================================
  // Slices
  // ===========================================================================
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    localparam int unsigned LSB = slice * SLICE_BITS;

    inv_tcam_slice #(
        .ENTRIES   (ENTRIES),
        .SLICE_BITS(SLICE_BITS)
    ) u_slice (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .search_valid_i(search_valid),
        .search_value_i(search_key[LSB+:SLICE_BITS]),
        .next_valid_i  (next_valid),
        .next_half_i   (next_half[slice]),
        .match_o       (slice_match[slice]),
        .walk_start_i  (walk_start_i),
        .walk_value_i  (walk_value_i[LSB+:SLICE_BITS]),
        .walk_mask_i   (walk_mask_i[LSB+:SLICE_BITS]),
        .walk_column_i (column),
        .walk_busy_o   (slice_busy[slice])
    );
  end

  // ===========================================================================
  // Priority tree
  // ===========================================================================
  inv_tcam_prio #(
      .ENTRIES(ENTRIES),
      .STAGES (TREE_STAGES)
  ) u_prio (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(tree_valid),
      .found_i(tree_found),
      .prio_i (tree_prio),
      .valid_o(root_valid),
      .found_o(root_found),
      .prio_o (root_prio),
      .slot_o (root_slot)
  );

endmodule
