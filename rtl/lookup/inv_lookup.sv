// =============================================================================
// inv_lookup.sv : lookup pipeline, update slots and commands
// =============================================================================

`include "inv_assert.svh"

module inv_lookup
  import inv_pkg::*;
#(
    parameter int unsigned NUM_BANKS       = NUM_BANKS_DEF,
    parameter int unsigned BANK_ENTRIES    = BANK_ENTRIES_DEF,
    parameter int unsigned TCAM_ENTRIES    = TCAM_ENTRIES_DEF,
    parameter int unsigned TCAM_SLICE_BITS = TCAM_SLICE_BITS_DEF,
    parameter int unsigned NUM_SRCS        = 2
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    output logic                        ready_o,
    input  logic                        key_valid_i,
    input  inv_key_req_t                key_i,
    output logic                        result_valid_o,
    output inv_result_t                 result_o,
    input  logic                        cmd_valid_i,
    input  inv_cmd_t                    cmd_i,
    output logic                        cmd_ready_o,
    output logic                        cpl_valid_o,
    output inv_cpl_t                    cpl_o,
    output logic                        rule_op_valid_o,
    output inv_rule_op_t                rule_op_o,
    input  logic                        rule_op_done_i,
    input  logic         [NUM_SRCS-1:0] retire_i
);

  localparam int unsigned RULE_IDS = NUM_BANKS * BANK_ENTRIES + TCAM_ENTRIES;

  // ===========================================================================
  // Issue, action RAM and result
  // ===========================================================================
  logic                          issue_valid;
  inv_key_t                      issue_key;
  logic                          slot_gnt;
  logic                          slot_act;
  logic          [RULE_ID_W-1:0] slot_rule;
  logic                          slot_busy;
  inv_cmd_t                      cmd;
  inv_bank_hit_t                 winner;

  inv_lookup_action #(
      .RULE_IDS(RULE_IDS)
  ) u_action (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .key_valid_i   (key_valid_i),
      .key_i         (key_i),
      .issue_valid_o (issue_valid),
      .issue_key_o   (issue_key),
      .slot_gnt_i    (slot_gnt),
      .slot_act_i    (slot_act),
      .slot_rule_i   (slot_rule),
      .cmd_action_i  (cmd.action),
      .slot_busy_o   (slot_busy),
      .winner_i      (winner),
      .result_valid_o(result_valid_o),
      .result_o      (result_o)
  );

  // ===========================================================================
  // Sub-units
  // ===========================================================================
  logic                          exact_ready;
  inv_bank_hit_t [NUM_BANKS-1:0] exact_hit;
  logic                          exact_cmd_valid;
  logic                          exact_done;
  inv_status_e                   exact_status;
  logic          [    CNT_W-1:0] exact_data;
  logic                          exact_slot_req;
  logic                          exact_slot_gnt;
  logic                          exact_slot_act;
  logic          [RULE_ID_W-1:0] exact_slot_rule;
  logic                          exact_slot_drain;
  logic                          exact_rule_op_valid;
  inv_rule_op_t                  exact_rule_op;
  logic                          exact_rule_op_done;

  logic                          tcam_ready;
  inv_tcam_hit_t                 tcam_hit;
  logic                          tcam_cmd_valid;
  logic                          tcam_done;
  inv_status_e                   tcam_status;
  logic          [    CNT_W-1:0] tcam_data;
  logic                          tcam_slot_req;
  logic                          tcam_slot_gnt;
  logic                          tcam_slot_act;
  logic          [RULE_ID_W-1:0] tcam_slot_rule;
  logic                          tcam_slot_drain;
  logic                          tcam_rule_op_valid;
  inv_rule_op_t                  tcam_rule_op;
  logic                          tcam_rule_op_done;

  inv_exact_path #(
      .NUM_BANKS   (NUM_BANKS),
      .BANK_ENTRIES(BANK_ENTRIES),
      .RULE_IDS    (RULE_IDS)
  ) u_exact (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ready_o        (exact_ready),
      .key_valid_i    (issue_valid),
      .key_i          (issue_key),
      .hit_o          (exact_hit),
      .cmd_valid_i    (exact_cmd_valid),
      .cmd_i          (cmd),
      .cmd_done_o     (exact_done),
      .cmd_status_o   (exact_status),
      .cmd_data_o     (exact_data),
      .slot_req_o     (exact_slot_req),
      .slot_gnt_i     (exact_slot_gnt),
      .slot_act_o     (exact_slot_act),
      .slot_rule_o    (exact_slot_rule),
      .slot_drain_o   (exact_slot_drain),
      .rule_op_valid_o(exact_rule_op_valid),
      .rule_op_o      (exact_rule_op),
      .rule_op_done_i (exact_rule_op_done)
  );

  inv_tcam_path #(
      .TCAM_ENTRIES   (TCAM_ENTRIES),
      .TCAM_SLICE_BITS(TCAM_SLICE_BITS),
      .RULE_IDS       (RULE_IDS)
  ) u_tcam (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ready_o        (tcam_ready),
      .key_valid_i    (issue_valid),
      .key_i          (issue_key),
      .hit_o          (tcam_hit),
      .cmd_valid_i    (tcam_cmd_valid),
      .cmd_i          (cmd),
      .cmd_done_o     (tcam_done),
      .cmd_status_o   (tcam_status),
      .cmd_data_o     (tcam_data),
      .slot_req_o     (tcam_slot_req),
      .slot_gnt_i     (tcam_slot_gnt),
      .slot_act_o     (tcam_slot_act),
      .slot_rule_o    (tcam_slot_rule),
      .slot_drain_o   (tcam_slot_drain),
      .rule_op_valid_o(tcam_rule_op_valid),
      .rule_op_o      (tcam_rule_op),
      .rule_op_done_i (tcam_rule_op_done)
  );

  // ===========================================================================
  // Resolve
  // ===========================================================================
  inv_bank_hit_t tcam_rule_hit;

  assign tcam_rule_hit = '{hit: tcam_hit.hit, rule_id: tcam_hit.rule_id, prio: tcam_hit.prio};

  inv_resolve #(
      .NUM_BANKS(NUM_BANKS)
  ) u_resolve (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .bank_hit_i(exact_hit),
      .tcam_hit_i(tcam_rule_hit),
      .winner_o  (winner)
  );

  // ===========================================================================
  // Commands and slot grants
  // ===========================================================================
  inv_lookup_cmd #(
      .NUM_SRCS(NUM_SRCS)
  ) u_cmd (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .exact_ready_i        (exact_ready),
      .tcam_ready_i         (tcam_ready),
      .ready_o              (ready_o),
      .key_valid_i          (key_valid_i),
      .key_src_i            (key_i.src),
      .retire_i             (retire_i),
      .issue_valid_i        (issue_valid),
      .cmd_valid_i          (cmd_valid_i),
      .cmd_i                (cmd_i),
      .cmd_ready_o          (cmd_ready_o),
      .cmd_o                (cmd),
      .cpl_valid_o          (cpl_valid_o),
      .cpl_o                (cpl_o),
      .exact_cmd_valid_o    (exact_cmd_valid),
      .exact_done_i         (exact_done),
      .exact_status_i       (exact_status),
      .exact_data_i         (exact_data),
      .exact_slot_req_i     (exact_slot_req),
      .exact_slot_gnt_o     (exact_slot_gnt),
      .exact_slot_act_i     (exact_slot_act),
      .exact_slot_rule_i    (exact_slot_rule),
      .exact_slot_drain_i   (exact_slot_drain),
      .exact_rule_op_valid_i(exact_rule_op_valid),
      .exact_rule_op_i      (exact_rule_op),
      .exact_rule_op_done_o (exact_rule_op_done),
      .tcam_cmd_valid_o     (tcam_cmd_valid),
      .tcam_done_i          (tcam_done),
      .tcam_status_i        (tcam_status),
      .tcam_data_i          (tcam_data),
      .tcam_slot_req_i      (tcam_slot_req),
      .tcam_slot_gnt_o      (tcam_slot_gnt),
      .tcam_slot_act_i      (tcam_slot_act),
      .tcam_slot_rule_i     (tcam_slot_rule),
      .tcam_slot_drain_i    (tcam_slot_drain),
      .tcam_rule_op_valid_i (tcam_rule_op_valid),
      .tcam_rule_op_i       (tcam_rule_op),
      .tcam_rule_op_done_o  (tcam_rule_op_done),
      .slot_gnt_o           (slot_gnt),
      .slot_act_o           (slot_act),
      .slot_rule_o          (slot_rule),
      .slot_busy_i          (slot_busy),
      .rule_op_valid_o      (rule_op_valid_o),
      .rule_op_o            (rule_op_o),
      .rule_op_done_i       (rule_op_done_i)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT(tcam_slot_in_range, tcam_hit.hit |-> (32'(tcam_hit.slot) < TCAM_ENTRIES))
  `INV_ASSERT(key_after_ready, key_valid_i |-> ready_o)
  `INV_ASSERT_KNOWN(key_valid_known, key_valid_i)

`ifndef SYNTHESIS
  // Hits are checked against a copy of the issue pipeline that exists for
  // simulation only, so the connections above stay free of logic.
  logic [TCAM_LAT:1]    check_valid_q;
  logic [NUM_BANKS-1:0] exact_hit_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= '0;
    end else begin
      check_valid_q <= {check_valid_q[TCAM_LAT-1:1], issue_valid};
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_hit_any
    assign exact_hit_any[bank] = exact_hit[bank].hit;
  end

  `INV_ASSERT(exact_hit_needs_key, (|exact_hit_any) |-> check_valid_q[EXACT_LAT])
  `INV_ASSERT(tcam_hit_needs_key, tcam_hit.hit |-> check_valid_q[TCAM_LAT])
`endif

endmodule
