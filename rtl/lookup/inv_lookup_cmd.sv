// =============================================================================
// inv_lookup_cmd.sv : command dispatch and update slot grants
// =============================================================================

`include "inv_assert.svh"

module inv_lookup_cmd
  import inv_pkg::*;
#(
    parameter int unsigned NUM_SRCS = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic exact_ready_i,
    input  logic tcam_ready_i,
    output logic ready_o,

    // keys, for the drain and the slot grants
    input logic                key_valid_i,
    input logic [   SRC_W-1:0] key_src_i,
    input logic [NUM_SRCS-1:0] retire_i,
    input logic                issue_valid_i,

    // commands
    input  logic     cmd_valid_i,
    input  inv_cmd_t cmd_i,
    output logic     cmd_ready_o,
    output inv_cmd_t cmd_o,
    output logic     cpl_valid_o,
    output inv_cpl_t cpl_o,

    // exact engine
    output logic                         exact_cmd_valid_o,
    input  logic                         exact_done_i,
    input  inv_status_e                  exact_status_i,
    input  logic         [    CNT_W-1:0] exact_data_i,
    input  logic                         exact_slot_req_i,
    output logic                         exact_slot_gnt_o,
    input  logic                         exact_slot_act_i,
    input  logic         [RULE_ID_W-1:0] exact_slot_rule_i,
    input  logic                         exact_slot_drain_i,
    input  logic                         exact_rule_op_valid_i,
    input  inv_rule_op_t                 exact_rule_op_i,
    output logic                         exact_rule_op_done_o,

    // ternary engine
    output logic                         tcam_cmd_valid_o,
    input  logic                         tcam_done_i,
    input  inv_status_e                  tcam_status_i,
    input  logic         [    CNT_W-1:0] tcam_data_i,
    input  logic                         tcam_slot_req_i,
    output logic                         tcam_slot_gnt_o,
    input  logic                         tcam_slot_act_i,
    input  logic         [RULE_ID_W-1:0] tcam_slot_rule_i,
    input  logic                         tcam_slot_drain_i,
    input  logic                         tcam_rule_op_valid_i,
    input  inv_rule_op_t                 tcam_rule_op_i,
    output logic                         tcam_rule_op_done_o,

    // granted slot, to the action stage
    output logic                 slot_gnt_o,
    output logic                 slot_act_o,
    output logic [RULE_ID_W-1:0] slot_rule_o,
    input  logic                 slot_busy_i,

    // rule ops of the active engine
    output logic         rule_op_valid_o,
    output inv_rule_op_t rule_op_o,
    input  logic         rule_op_done_i
);

  assign ready_o = exact_ready_i && tcam_ready_i;

  // ===========================================================================
  // Slot grants
  // ===========================================================================
  // Only the active engine requests. Exact wins a collision so that the two
  // grants stay exclusive even if that rule is broken.
  logic slot_gnt;
  logic slot_drain;

  assign exact_slot_gnt_o = exact_slot_req_i && !issue_valid_i;
  assign tcam_slot_gnt_o  = tcam_slot_req_i && !issue_valid_i && !exact_slot_req_i;
  assign slot_gnt         = exact_slot_gnt_o || tcam_slot_gnt_o;

  always_comb begin
    if (exact_slot_gnt_o) begin
      slot_act_o  = exact_slot_act_i;
      slot_rule_o = exact_slot_rule_i;
      slot_drain  = exact_slot_drain_i;
    end else begin
      slot_act_o  = tcam_slot_gnt_o && tcam_slot_act_i;
      slot_rule_o = tcam_slot_rule_i;
      slot_drain  = tcam_slot_gnt_o && tcam_slot_drain_i;
    end
  end

  assign slot_gnt_o = slot_gnt;

  // ===========================================================================
  // Drain
  // ===========================================================================
  logic drain_busy;

  inv_drain #(
      .NUM_SRCS(NUM_SRCS)
  ) u_drain (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .issue_i    (key_valid_i),
      .issue_src_i(key_src_i),
      .retire_i   (retire_i),
      .drain_i    (slot_drain),
      .busy_o     (drain_busy)
  );

  // ===========================================================================
  // Commands
  // ===========================================================================
  logic                    active_q;
  logic                    exact_run_q;
  logic                    tcam_run_q;
  logic                    sel_tcam_q;
  logic                    done_q;
  inv_status_e             status_q;
  logic        [CNT_W-1:0] data_q;
  logic                    cpl_valid_q;
  inv_cpl_t                cpl_q;
  inv_cmd_t                cmd_q;
  logic                    accept;
  logic                    exact_op;
  logic                    tcam_op;
  logic                    slots_pending;
  logic                    complete;

  always_comb begin
    exact_op = 1'b0;
    tcam_op  = 1'b0;
    case (cmd_i.opcode)
      CMD_EXACT_INSERT, CMD_EXACT_DELETE, CMD_EXACT_MODIFY, CMD_PROFILE_SET: exact_op = 1'b1;
      CMD_TCAM_WRITE, CMD_TCAM_MODIFY, CMD_TCAM_DELETE:                      tcam_op = 1'b1;
      CMD_NOP, CMD_STATS_READ:                                               ;
      default:                                                               ;
    endcase
  end

  // Not ready in the completion cycle, so a command that the controller
  // still holds in that cycle is never taken twice.
  assign accept        = cmd_valid_i && ready_o && !active_q && !cpl_valid_q;
  assign cmd_ready_o   = accept;

  // Every slot must have passed the action stage; the write in that stage
  // itself lands at the edge that raises the completion.
  assign slots_pending = slot_gnt || slot_busy_i;
  assign complete      = done_q && !slots_pending && !drain_busy;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      cmd_q <= cmd_i;
    end
  end

  assign cmd_o = cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      exact_run_q <= 1'b0;
      tcam_run_q  <= 1'b0;
      sel_tcam_q  <= 1'b0;
      done_q      <= 1'b0;
      status_q    <= ST_OK;
      data_q      <= '0;
      cpl_valid_q <= 1'b0;
      cpl_q       <= '0;
    end else begin
      cpl_valid_q <= 1'b0;

      // accept and dispatch, an opcode of neither engine completes at once
      if (accept) begin
        active_q    <= 1'b1;
        exact_run_q <= exact_op;
        tcam_run_q  <= tcam_op;
        sel_tcam_q  <= tcam_op;
        if (!exact_op && !tcam_op) begin
          done_q   <= 1'b1;
          status_q <= ST_BAD_ARG;
          data_q   <= '0;
        end
      end

      // engine completion, held
      if (exact_run_q && exact_done_i) begin
        exact_run_q <= 1'b0;
        done_q      <= 1'b1;
        status_q    <= exact_status_i;
        data_q      <= exact_data_i;
      end
      if (tcam_run_q && tcam_done_i) begin
        tcam_run_q <= 1'b0;
        done_q     <= 1'b1;
        status_q   <= tcam_status_i;
        data_q     <= tcam_data_i;
      end

      // forward once slots and drain are through
      if (complete) begin
        done_q <= 1'b0;
        active_q <= 1'b0;
        cpl_valid_q <= 1'b1;
        cpl_q <= '{
            tag: cmd_q.tag,
            opcode: cmd_q.opcode,
            status: status_q,
            data0: data_q,
            data1: '0
        };
      end
    end
  end

  assign exact_cmd_valid_o    = exact_run_q;
  assign tcam_cmd_valid_o     = tcam_run_q;
  assign cpl_valid_o          = cpl_valid_q;
  assign cpl_o                = cpl_q;

  // ===========================================================================
  // Rule ops of the active engine
  // ===========================================================================
  assign rule_op_valid_o      = sel_tcam_q ? tcam_rule_op_valid_i : exact_rule_op_valid_i;
  assign rule_op_o            = sel_tcam_q ? tcam_rule_op_i : exact_rule_op_i;
  assign exact_rule_op_done_o = rule_op_done_i && !sel_tcam_q;
  assign tcam_rule_op_done_o  = rule_op_done_i && sel_tcam_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_INIT(sources_in_range, (NUM_SRCS >= 1) && (NUM_SRCS <= (1 << SRC_W)))

  // commands
  `INV_ASSERT_NEVER(one_active_command, accept && active_q)
  `INV_ASSERT_NEVER(one_engine_running, exact_run_q && tcam_run_q)
  `INV_ASSERT_NEVER(done_while_idle_exact, exact_done_i && !exact_run_q)
  `INV_ASSERT_NEVER(done_while_idle_tcam, tcam_done_i && !tcam_run_q)
  `INV_ASSERT_NEVER(slot_after_done, done_q && (exact_slot_req_i || tcam_slot_req_i))
  `INV_ASSERT(cpl_only_when_active, cpl_valid_q |-> !active_q)
  `INV_ASSERT_KNOWN(cmd_ready_known, cmd_ready_o)
  `INV_ASSERT_KNOWN(cpl_valid_known, cpl_valid_o)

  // slots and rule ops
  `INV_ASSERT_NEVER(one_slot_request, exact_slot_req_i && tcam_slot_req_i)
  `INV_ASSERT_NEVER(
      slot_request_other_engine,
      (exact_slot_req_i && sel_tcam_q && active_q) || (tcam_slot_req_i && !sel_tcam_q && active_q))
  `INV_ASSERT_NEVER(rule_op_other_engine,
                    (exact_rule_op_valid_i && sel_tcam_q) || (tcam_rule_op_valid_i && !sel_tcam_q))
  `INV_ASSERT(rule_op_in_command, rule_op_valid_o |-> active_q)

endmodule
