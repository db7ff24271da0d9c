// =============================================================================
// inv_tcam_upd.sv : ternary write, modify and delete engine
// =============================================================================

`include "inv_assert.svh"

// A write runs the column rewrite and RULE_PREP side by side and asks for its
// commit slot only when both are done. Every command holds its slot fields
// until the slot has passed the last table stage, so the next command sees
// the valid bits and rule IDs that this one left.
module inv_tcam_upd
  import inv_pkg::*;
#(
    parameter int unsigned  ENTRIES  = TCAM_ENTRIES_DEF,
    parameter int unsigned  RULE_IDS = NUM_BANKS_DEF * BANK_ENTRIES_DEF + TCAM_ENTRIES_DEF,
    parameter int unsigned  KEY_BITS = KEY_W,
    localparam int unsigned IDX_W    = clog2_min1(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // command
    input  logic               cmd_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Tag, bank, profile and action belong to the lookup integrator, and the
    // key and mask are used only up to KEY_BITS.
    input  inv_cmd_t           cmd_i,
    // verilator lint_on UNUSEDSIGNAL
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
    input  logic         rule_op_done_i,

    // slot writes into the search pipeline
    output logic                        op_valid_o,
    output inv_opcode_e                 op_code_o,
    output logic        [    IDX_W-1:0] op_slot_o,
    output logic                        op_retire_en_o,
    output logic        [    IDX_W-1:0] op_retire_slot_o,
    output logic        [   PRIO_W-1:0] op_prio_o,
    output logic        [RULE_ID_W-1:0] op_rule_o,
    input  logic                        op_busy_i,

    // slot state
    input logic                 slot_valid_i,
    input logic [RULE_ID_W-1:0] slot_rule_i,
    input logic                 retire_valid_i,
    input logic [RULE_ID_W-1:0] retire_rule_i,

    // column rewrite
    output logic                walk_start_o,
    output logic [KEY_BITS-1:0] walk_value_o,
    output logic [KEY_BITS-1:0] walk_mask_o,
    input  logic                walk_busy_i
);

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_CHECK  = 3'd1,
    ST_PREP   = 3'd2,
    ST_SLOT   = 3'd3,
    ST_DEACT  = 3'd4,
    ST_SETTLE = 3'd5,
    ST_DONE   = 3'd6
  } state_e;

  // ===========================================================================
  // Registers
  // ===========================================================================
  state_e                       state_q;
  state_e                       state_d;
  inv_opcode_e                  code_q;
  logic         [    IDX_W-1:0] slot_q;
  logic                         retire_en_q;
  logic         [    IDX_W-1:0] retire_q;
  logic         [   PRIO_W-1:0] prio_q;
  logic         [RULE_ID_W-1:0] new_rule_q;
  logic         [TIMEOUT_W-1:0] timeout_q;
  logic         [ KEY_BITS-1:0] value_q;
  logic         [ KEY_BITS-1:0] mask_q;
  logic                         bad_q;
  logic         [RULE_ID_W-1:0] act_rule_q;
  logic         [RULE_ID_W-1:0] gone_rule_q;
  logic                         gone_live_q;
  logic                         slot_req_q;
  logic                         rule_op_valid_q;
  logic                         rule_op_seen_q;
  inv_rule_op_t                 rule_op_q;
  inv_status_e                  status_q;

  // ===========================================================================
  // Argument checks
  // ===========================================================================
  logic                         is_tcam;
  logic                         is_write;
  logic                         slot_range_bad;
  logic                         write_args_bad;
  logic                         args_bad;

  assign is_tcam  = (cmd_i.opcode == CMD_TCAM_WRITE) || (cmd_i.opcode == CMD_TCAM_MODIFY)
                 || (cmd_i.opcode == CMD_TCAM_DELETE);
  assign is_write = (cmd_i.opcode == CMD_TCAM_WRITE);

  assign slot_range_bad = (32'(cmd_i.slot) >= ENTRIES);
  assign write_args_bad = (32'(cmd_i.rule_id) >= RULE_IDS)
                       || (cmd_i.retire_en
                           && ((32'(cmd_i.retire_slot) >= ENTRIES)
                               || (cmd_i.retire_slot == cmd_i.slot)));
  assign args_bad = !is_tcam || slot_range_bad || (is_write && write_args_bad);

  // ===========================================================================
  // Control
  // ===========================================================================
  logic drain;
  logic rule_op_ready;
  logic walk_start;
  logic start_prep;
  logic start_slot;
  logic start_deact;
  logic finish;
  inv_status_e finish_status;

  assign drain         = (code_q == CMD_TCAM_DELETE) || ((code_q == CMD_TCAM_WRITE) && retire_en_q);
  assign rule_op_ready = rule_op_seen_q || rule_op_done_i;

  always_comb begin
    state_d       = state_q;
    walk_start    = 1'b0;
    start_prep    = 1'b0;
    start_slot    = 1'b0;
    start_deact   = 1'b0;
    finish        = 1'b0;
    finish_status = ST_OK;

    case (state_q)
      ST_IDLE: begin
        if (cmd_valid_i) begin
          state_d = ST_CHECK;
        end
      end

      ST_CHECK: begin
        if (bad_q) begin
          finish        = 1'b1;
          finish_status = ST_BAD_ARG;
        end else if (code_q == CMD_TCAM_WRITE) begin
          if (slot_valid_i) begin
            finish        = 1'b1;
            finish_status = ST_BUSY;
          end else begin
            walk_start = 1'b1;
            start_prep = 1'b1;
            state_d    = ST_PREP;
          end
        end else if (!slot_valid_i) begin
          finish        = 1'b1;
          finish_status = ST_NOT_FOUND;
        end else if (code_q == CMD_TCAM_MODIFY) begin
          start_prep = 1'b1;
          state_d    = ST_PREP;
        end else begin
          start_slot = 1'b1;
          state_d    = ST_SLOT;
        end
      end

      ST_PREP: begin
        if (rule_op_ready && !walk_busy_i) begin
          start_slot = 1'b1;
          state_d    = ST_SLOT;
        end
      end

      // A retire slot that was already invalid still drains, but its rule ID
      // is stale and may belong to a live rule by now, so it is not disarmed.
      ST_SLOT: begin
        if (slot_gnt_i) begin
          if (drain && gone_live_q) begin
            start_deact = 1'b1;
            state_d     = ST_DEACT;
          end else begin
            state_d = ST_SETTLE;
          end
        end
      end

      ST_DEACT: begin
        if (rule_op_done_i) begin
          state_d = ST_SETTLE;
        end
      end

      ST_SETTLE: begin
        if (!op_busy_i) begin
          state_d = ST_DONE;
        end
      end

      ST_DONE: begin
        state_d = ST_IDLE;
      end

      default: begin
        state_d = ST_IDLE;
      end
    endcase

    if (finish) begin
      state_d = ST_DONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ST_IDLE;
      slot_req_q      <= 1'b0;
      rule_op_valid_q <= 1'b0;
      rule_op_seen_q  <= 1'b0;
      rule_op_q       <= '0;
      status_q        <= ST_OK;
    end else begin
      state_q <= state_d;

      // slot request
      if (start_slot) begin
        slot_req_q <= 1'b1;
      end else if (slot_gnt_i) begin
        slot_req_q <= 1'b0;
      end

      // rule op
      if (start_prep) begin
        rule_op_valid_q <= 1'b1;
        rule_op_seen_q  <= 1'b0;
        if (code_q == CMD_TCAM_WRITE) begin
          rule_op_q <= '{kind: RULE_PREP, rule_id: new_rule_q, timeout: timeout_q};
        end else begin
          rule_op_q <= '{kind: RULE_TIMEOUT, rule_id: slot_rule_i, timeout: timeout_q};
        end
      end else if (start_deact) begin
        rule_op_valid_q <= 1'b1;
        rule_op_seen_q  <= 1'b0;
        rule_op_q       <= '{kind: RULE_DEACTIVATE, rule_id: gone_rule_q, timeout: '0};
      end else if (rule_op_done_i) begin
        rule_op_valid_q <= 1'b0;
        rule_op_seen_q  <= 1'b1;
      end

      // completion
      if (finish) begin
        status_q <= finish_status;
      end else if ((state_q == ST_SETTLE) && !op_busy_i) begin
        status_q <= ST_OK;
      end
    end
  end

  // held command fields
  always_ff @(posedge clk_i) begin
    if ((state_q == ST_IDLE) && cmd_valid_i) begin
      code_q      <= cmd_i.opcode;
      slot_q      <= cmd_i.slot[IDX_W-1:0];
      retire_en_q <= cmd_i.retire_en;
      retire_q    <= cmd_i.retire_slot[IDX_W-1:0];
      prio_q      <= cmd_i.prio;
      new_rule_q  <= cmd_i.rule_id;
      timeout_q   <= cmd_i.timeout;
      value_q     <= cmd_i.key[KEY_BITS-1:0];
      mask_q      <= cmd_i.mask[KEY_BITS-1:0];
      bad_q       <= args_bad;
    end
    if (state_q == ST_CHECK) begin
      act_rule_q  <= (code_q == CMD_TCAM_WRITE) ? new_rule_q : slot_rule_i;
      gone_rule_q <= (code_q == CMD_TCAM_WRITE) ? retire_rule_i : slot_rule_i;
      gone_live_q <= (code_q == CMD_TCAM_WRITE) ? retire_valid_i : slot_valid_i;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign cmd_done_o       = (state_q == ST_DONE);
  assign cmd_status_o     = status_q;
  assign cmd_data_o       = '0;

  assign slot_req_o       = slot_req_q;
  assign slot_act_o       = (code_q == CMD_TCAM_WRITE) || (code_q == CMD_TCAM_MODIFY);
  assign slot_rule_o      = act_rule_q;
  assign slot_drain_o     = drain;

  assign rule_op_valid_o  = rule_op_valid_q;
  assign rule_op_o        = rule_op_q;

  assign op_valid_o       = slot_gnt_i && slot_req_q;
  assign op_code_o        = code_q;
  assign op_slot_o        = slot_q;
  assign op_retire_en_o   = retire_en_q;
  assign op_retire_slot_o = retire_q;
  assign op_prio_o        = prio_q;
  assign op_rule_o        = new_rule_q;

  assign walk_start_o     = walk_start;
  assign walk_value_o     = value_q;
  assign walk_mask_o      = mask_q;

  // ===========================================================================
  // Checks
  // ===========================================================================
  `INV_ASSERT_NEVER(upd_grant_without_request, slot_gnt_i && !slot_req_q)
  `INV_ASSERT(upd_request_held, (slot_req_q && !slot_gnt_i) |=> slot_req_q)
  `INV_ASSERT_NEVER(upd_request_outside_slot, slot_req_q && (state_q != ST_SLOT))
  `INV_ASSERT_NEVER(upd_done_without_op, rule_op_done_i && !rule_op_valid_q)
  `INV_ASSERT(upd_rule_op_held,
              (rule_op_valid_q && !rule_op_done_i) |=> (rule_op_valid_q && $stable(rule_op_q)))
  `INV_ASSERT(upd_cmd_held, (cmd_valid_i && !cmd_done_o) |=> (cmd_valid_i && $stable(cmd_i)))
  `INV_ASSERT_NEVER(upd_walk_in_slot, slot_req_q && walk_busy_i)
  `INV_ASSERT_KNOWN(upd_state_known, state_q)

endmodule
