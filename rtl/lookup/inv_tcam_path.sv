// =============================================================================
// inv_tcam_path.sv : ternary lookup path with its update engine
// =============================================================================

`include "inv_assert.svh"

module inv_tcam_path
  import inv_pkg::*;
#(
    parameter  int unsigned TCAM_ENTRIES    = TCAM_ENTRIES_DEF,
    parameter  int unsigned TCAM_SLICE_BITS = TCAM_SLICE_BITS_DEF,
    parameter  int unsigned RULE_IDS        = NUM_BANKS_DEF * BANK_ENTRIES_DEF + TCAM_ENTRIES_DEF,
    localparam int unsigned IDX_W           = clog2_min1(TCAM_ENTRIES)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic ready_o,

    // search
    input  logic          key_valid_i,
    input  inv_key_t      key_i,
    output inv_tcam_hit_t hit_o,

    // command
    input  logic               cmd_valid_i,
    input  inv_cmd_t           cmd_i,
    output logic               cmd_done_o,
    output inv_status_e        cmd_status_o,
    output logic        [63:0] cmd_data_o,

    // update slot
    output logic                 slot_req_o,
    input  logic                 slot_gnt_i,
    output logic                 slot_act_o,
    output logic [RULE_ID_W-1:0] slot_rule_o,
    output logic                 slot_drain_o,

    // per-rule side effects
    output logic         rule_op_valid_o,
    output inv_rule_op_t rule_op_o,
    input  logic         rule_op_done_i
);

  // ---------------------------------------------------------------------------
  // Engine to search
  // ---------------------------------------------------------------------------
  logic                        op_valid;
  inv_opcode_e                 op_code;
  logic        [    IDX_W-1:0] op_slot;
  logic                        op_retire_en;
  logic        [    IDX_W-1:0] op_retire_slot;
  logic        [   PRIO_W-1:0] op_prio;
  logic        [RULE_ID_W-1:0] op_rule;
  logic                        op_busy;
  logic                        slot_valid;
  logic        [RULE_ID_W-1:0] slot_rule;
  logic                        retire_valid;
  logic        [RULE_ID_W-1:0] retire_rule;
  logic                        walk_start;
  logic        [    KEY_W-1:0] walk_value;
  logic        [    KEY_W-1:0] walk_mask;
  logic                        walk_busy;

  // ---------------------------------------------------------------------------
  // Search
  // ---------------------------------------------------------------------------
  inv_tcam #(
      .ENTRIES   (TCAM_ENTRIES),
      .SLICE_BITS(TCAM_SLICE_BITS)
  ) u_tcam (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_o         (ready_o),
      .key_valid_i     (key_valid_i),
      .key_i           (key_i),
      .hit_o           (hit_o),
      .op_valid_i      (op_valid),
      .op_code_i       (op_code),
      .op_slot_i       (op_slot),
      .op_retire_en_i  (op_retire_en),
      .op_retire_slot_i(op_retire_slot),
      .op_prio_i       (op_prio),
      .op_rule_i       (op_rule),
      .op_busy_o       (op_busy),
      .slot_valid_o    (slot_valid),
      .slot_rule_o     (slot_rule),
      .retire_valid_o  (retire_valid),
      .retire_rule_o   (retire_rule),
      .walk_start_i    (walk_start),
      .walk_value_i    (walk_value),
      .walk_mask_i     (walk_mask),
      .walk_busy_o     (walk_busy)
  );

  // ---------------------------------------------------------------------------
  // Update engine
  // ---------------------------------------------------------------------------
  inv_tcam_upd #(
      .ENTRIES (TCAM_ENTRIES),
      .RULE_IDS(RULE_IDS)
  ) u_upd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_i           (cmd_i),
      .cmd_done_o      (cmd_done_o),
      .cmd_status_o    (cmd_status_o),
      .cmd_data_o      (cmd_data_o),
      .slot_req_o      (slot_req_o),
      .slot_gnt_i      (slot_gnt_i),
      .slot_act_o      (slot_act_o),
      .slot_rule_o     (slot_rule_o),
      .slot_drain_o    (slot_drain_o),
      .rule_op_valid_o (rule_op_valid_o),
      .rule_op_o       (rule_op_o),
      .rule_op_done_i  (rule_op_done_i),
      .op_valid_o      (op_valid),
      .op_code_o       (op_code),
      .op_slot_o       (op_slot),
      .op_retire_en_o  (op_retire_en),
      .op_retire_slot_o(op_retire_slot),
      .op_prio_o       (op_prio),
      .op_rule_o       (op_rule),
      .op_busy_i       (op_busy),
      .slot_valid_i    (slot_valid),
      .slot_rule_i     (slot_rule),
      .retire_valid_i  (retire_valid),
      .retire_rule_i   (retire_rule),
      .walk_start_o    (walk_start),
      .walk_value_o    (walk_value),
      .walk_mask_o     (walk_mask),
      .walk_busy_i     (walk_busy)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `INV_ASSERT_INIT(path_entries_range, (TCAM_ENTRIES >= 64) && (TCAM_ENTRIES <= MAX_TCAM_ENTRIES))
  `INV_ASSERT_INIT(path_slice_bits, (TCAM_SLICE_BITS == 8) || (TCAM_SLICE_BITS == 4))
  `INV_ASSERT_INIT(path_rule_ids, (RULE_IDS >= TCAM_ENTRIES) && (RULE_IDS <= MAX_RULE_IDS))
  `INV_ASSERT_NEVER(path_grant_on_key, slot_gnt_i && key_valid_i)

endmodule
