// =============================================================================
// inv_ctrl_seq.sv : command FIFO, sequencer and rule-op join
// =============================================================================

`include "inv_assert.svh"

module inv_ctrl_seq
  import inv_pkg::*;
#(
    parameter  int unsigned RULE_IDS    = 33280,
    parameter  int unsigned CMD_DEPTH   = 8,
    parameter  int unsigned CPL_DEPTH   = 16,
    localparam int unsigned CMD_CNT_W   = $clog2(CMD_DEPTH + 1),
    localparam int unsigned CPL_LEVEL_W = $clog2(CPL_DEPTH + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           tables_ready_i,
    // doorbell
    input  logic                           push_i,
    input  inv_cmd_t                       cmd_i,
    output logic                           cmd_full_o,
    output logic                           cmd_busy_o,
    // completions
    input  logic         [CPL_LEVEL_W-1:0] cpl_level_i,
    output logic                           cpl_push_o,
    output inv_cpl_t                       cpl_o,
    // lookup commands
    output logic                           lk_cmd_valid_o,
    output inv_cmd_t                       lk_cmd_o,
    input  logic                           lk_cmd_ready_i,
    input  logic                           lk_cpl_valid_i,
    input  inv_cpl_t                       lk_cpl_i,
    input  logic                           lk_rule_op_valid_i,
    input  inv_rule_op_t                   lk_rule_op_i,
    output logic                           lk_rule_op_done_o,
    // stats host port
    output logic                           st_host_valid_o,
    output inv_hop_t                       st_host_o,
    input  logic                           st_host_ready_i,
    input  logic                           st_host_rsp_valid_i,
    input  logic         [      CNT_W-1:0] st_host_packets_i,
    input  logic         [      CNT_W-1:0] st_host_bytes_i,
    // age
    output logic                           age_op_valid_o,
    output inv_rule_op_t                   age_op_o,
    input  logic                           age_op_ready_i,
    input  logic                           age_op_done_i
);

  localparam int unsigned CMD_W = $bits(inv_cmd_t);
  localparam logic [1:0] ACT_KIND_RESERVED = 2'd3;
  localparam int unsigned FIFO_DEPTH = CMD_DEPTH + 1;
  localparam int unsigned FIFO_W = $clog2(FIFO_DEPTH + 3) + 1;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_LOOKUP_REQ,
    SEQ_LOOKUP_WAIT,
    SEQ_STATS_REQ,
    SEQ_STATS_WAIT
  } seq_state_e;

  // ===========================================================================
  // Command FIFO
  // ===========================================================================

  logic                     head_valid;
  logic     [    CMD_W-1:0] head_bits;
  inv_cmd_t                 head;
  logic                     head_take;
  logic                     head_pop_q;
  logic                     fifo_full;
  logic     [   FIFO_W-1:0] fifo_count;
  logic     [CMD_CNT_W-1:0] stored_q;
  logic     [CMD_CNT_W-1:0] waiting;

  // A taken command leaves the FIFO one cycle later, from a register. The
  // pop drives the read enable of every RAM tile, so no input port may
  // reach it in the same cycle. The extra entry holds the taken command in
  // that cycle while eight more wait.
  inv_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(CMD_W)
  ) u_cmd_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .wdata_i(CMD_W'(cmd_i)),
      .full_o (fifo_full),
      .pop_i  (head_pop_q),
      .valid_o(head_valid),
      .rdata_o(head_bits),
      .count_o(fifo_count)
  );

  assign head = inv_cmd_t'(head_bits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q   <= '0;
      head_pop_q <= 1'b0;
    end else begin
      stored_q   <= stored_q + CMD_CNT_W'(push_i) - CMD_CNT_W'(head_pop_q);
      head_pop_q <= head_take;
    end
  end

  // commands not yet taken
  assign waiting = stored_q - CMD_CNT_W'(head_pop_q);
  assign cmd_full_o = (32'(waiting) == CMD_DEPTH);

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  seq_state_e                  state_q;
  logic        [    TAG_W-1:0] cur_tag_q;
  inv_opcode_e                 cur_opcode_q;
  logic        [RULE_ID_W-1:0] cur_rule_q;
  logic                        cur_clear_q;
  logic                        start;
  logic                        head_lookup;
  logic                        head_stats;
  logic                        head_bad;
  logic                        head_writes_action;
  logic                        head_act_reserved;
  logic                        stats_rsp;

  // a command that would install a reserved action kind never leaves here
  assign head_writes_action = (head.opcode == CMD_EXACT_INSERT) || (head.opcode == CMD_EXACT_MODIFY)
                           || (head.opcode == CMD_TCAM_WRITE) || (head.opcode == CMD_TCAM_MODIFY);
  assign head_act_reserved = head_writes_action && (2'(head.action.kind) == ACT_KIND_RESERVED);

  always_comb begin
    head_lookup = 1'b0;
    head_stats  = 1'b0;
    case (head.opcode)
      CMD_EXACT_INSERT, CMD_EXACT_MODIFY, CMD_TCAM_WRITE, CMD_TCAM_MODIFY:
      head_lookup = !head_act_reserved;
      CMD_EXACT_DELETE, CMD_TCAM_DELETE, CMD_PROFILE_SET: head_lookup = 1'b1;
      CMD_STATS_READ: head_stats = (32'(head.rule_id) < RULE_IDS);
      CMD_NOP: ;
      default: ;
    endcase
    head_bad = !head_lookup && !head_stats;
  end

  // a command starts only with room for its completion
  assign start = (state_q == SEQ_IDLE) && head_valid && !head_pop_q && tables_ready_i
              && (32'(cpl_level_i) < CPL_DEPTH);

  // lookup commands are taken when inv_lookup accepts them
  assign head_take = (start && !head_lookup) || ((state_q == SEQ_LOOKUP_REQ) && lk_cmd_ready_i);

  assign lk_cmd_valid_o = (state_q == SEQ_LOOKUP_REQ);
  assign lk_cmd_o = head;
  assign stats_rsp = (state_q == SEQ_STATS_WAIT) && st_host_rsp_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SEQ_IDLE;
      cur_tag_q    <= '0;
      cur_opcode_q <= CMD_NOP;
      cur_rule_q   <= '0;
      cur_clear_q  <= 1'b0;
    end else begin
      if (start) begin
        cur_tag_q    <= head.tag;
        cur_opcode_q <= head.opcode;
        cur_rule_q   <= head.rule_id;
        cur_clear_q  <= head.clear;
      end
      case (state_q)
        SEQ_IDLE: begin
          if (start && head_lookup) begin
            state_q <= SEQ_LOOKUP_REQ;
          end else if (start && head_stats) begin
            state_q <= SEQ_STATS_REQ;
          end
        end
        SEQ_LOOKUP_REQ: begin
          if (lk_cmd_ready_i) begin
            state_q <= SEQ_LOOKUP_WAIT;
          end
        end
        SEQ_LOOKUP_WAIT: begin
          if (lk_cpl_valid_i) begin
            state_q <= SEQ_IDLE;
          end
        end
        SEQ_STATS_REQ: begin
          if (st_host_ready_i) begin
            state_q <= SEQ_STATS_WAIT;
          end
        end
        SEQ_STATS_WAIT: begin
          if (st_host_rsp_valid_i) begin
            state_q <= SEQ_IDLE;
          end
        end
        default: state_q <= SEQ_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Completions, in command order
  // ===========================================================================

  always_comb begin
    cpl_push_o = 1'b0;
    cpl_o      = '0;
    cpl_o.tag  = cur_tag_q;
    if (start && head_bad) begin
      cpl_push_o   = 1'b1;
      cpl_o.tag    = head.tag;
      cpl_o.opcode = head.opcode;
      cpl_o.status = ST_BAD_ARG;
    end else if ((state_q == SEQ_LOOKUP_WAIT) && lk_cpl_valid_i) begin
      cpl_push_o   = 1'b1;
      cpl_o.opcode = cur_opcode_q;
      cpl_o.status = lk_cpl_i.status;
      cpl_o.data0  = lk_cpl_i.data0;
      cpl_o.data1  = lk_cpl_i.data1;
    end else if (stats_rsp) begin
      cpl_push_o   = 1'b1;
      cpl_o.opcode = CMD_STATS_READ;
      cpl_o.status = ST_OK;
      cpl_o.data0  = st_host_packets_i;
      cpl_o.data1  = st_host_bytes_i;
    end
  end

  assign cmd_busy_o = (waiting != '0) || (state_q != SEQ_IDLE);

  // ===========================================================================
  // Rule-op join: RULE_PREP clears the counters and sets up the age entry,
  // the other kinds go to the age entry only
  // ===========================================================================

  logic         rop_valid_q;
  inv_rule_op_t rop_q;
  logic         rop_stats_need;
  logic         rop_stats_sent_q;
  logic         rop_stats_done_q;
  logic         rop_age_sent_q;
  logic         rop_age_done_q;
  logic         rop_done_q;
  logic         rop_stats_valid;
  logic         seq_stats_valid;

  // The rule op is registered on its way in, so that no path runs from the
  // lookup unit through this one to the counters or the age unit in one
  // cycle. The copy falls in the cycle after the done pulse, together with
  // the request of the engine, so one op is never taken twice.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rop_valid_q <= 1'b0;
      rop_q       <= '0;
    end else begin
      rop_valid_q <= lk_rule_op_valid_i && !rop_done_q;
      rop_q       <= lk_rule_op_i;
    end
  end

  assign rop_stats_need = (rop_q.kind == RULE_PREP);
  assign rop_stats_valid = rop_valid_q && rop_stats_need && !rop_stats_sent_q && !rop_done_q;
  assign age_op_valid_o = rop_valid_q && !rop_age_sent_q && !rop_done_q;
  assign age_op_o = rop_q;
  assign seq_stats_valid = (state_q == SEQ_STATS_REQ);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rop_stats_sent_q <= 1'b0;
      rop_stats_done_q <= 1'b0;
      rop_age_sent_q   <= 1'b0;
      rop_age_done_q   <= 1'b0;
      rop_done_q       <= 1'b0;
    end else if (rop_done_q) begin
      // the engine drops the request in the cycle after the done pulse
      rop_stats_sent_q <= 1'b0;
      rop_stats_done_q <= 1'b0;
      rop_age_sent_q   <= 1'b0;
      rop_age_done_q   <= 1'b0;
      rop_done_q       <= 1'b0;
    end else begin
      if (rop_stats_valid && st_host_ready_i) begin
        rop_stats_sent_q <= 1'b1;
      end
      // rule ops come only while a lookup command runs, so the response is ours
      if (rop_stats_sent_q && st_host_rsp_valid_i) begin
        rop_stats_done_q <= 1'b1;
      end
      if (age_op_valid_o && age_op_ready_i) begin
        rop_age_sent_q <= 1'b1;
      end
      if (rop_age_sent_q && age_op_done_i) begin
        rop_age_done_q <= 1'b1;
      end
      rop_done_q <= rop_valid_q && rop_age_done_q && (rop_stats_done_q || !rop_stats_need);
    end
  end

  assign lk_rule_op_done_o = rop_done_q;

  // stats host port: STATS_READ or the clear of a rule op, never both
  always_comb begin
    st_host_valid_o = seq_stats_valid || rop_stats_valid;
    st_host_o       = '0;
    if (seq_stats_valid) begin
      st_host_o.kind    = cur_clear_q ? HOP_READ_CLEAR : HOP_READ;
      st_host_o.rule_id = cur_rule_q;
    end else begin
      st_host_o.kind    = HOP_CLEAR;
      st_host_o.rule_id = rop_q.rule_id;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic lk_cpl_ours;

  assign lk_cpl_ours = (lk_cpl_i.tag == cur_tag_q) && (lk_cpl_i.opcode == cur_opcode_q);

  `INV_ASSERT_NEVER(seq_push_full, push_i && cmd_full_o)
  `INV_ASSERT_NEVER(seq_fifo_overflow, push_i && fifo_full)
  `INV_ASSERT(seq_fifo_count, fifo_count == FIFO_W'(stored_q))
  `INV_ASSERT_NEVER(seq_pop_empty, head_pop_q && !head_valid)
  `INV_ASSERT_NEVER(seq_host_both, seq_stats_valid && rop_stats_valid)
  `INV_ASSERT_NEVER(seq_reserved_action_out, lk_cmd_valid_o && head_act_reserved)
  `INV_ASSERT_NEVER(
      seq_rule_op_outside,
      lk_rule_op_valid_i && !((state_q == SEQ_LOOKUP_WAIT) || (state_q == SEQ_LOOKUP_REQ)))
  `INV_ASSERT_NEVER(seq_cpl_outside, lk_cpl_valid_i && (state_q != SEQ_LOOKUP_WAIT))
  `INV_ASSERT(seq_cpl_matches, (lk_cpl_valid_i && (state_q == SEQ_LOOKUP_WAIT)) |-> lk_cpl_ours)
  `INV_ASSERT_NEVER(seq_age_done_unsent, age_op_done_i && !rop_age_sent_q)
  `INV_ASSERT_NEVER(seq_stats_rsp_unsent,
                    st_host_rsp_valid_i && !rop_stats_sent_q && (state_q != SEQ_STATS_WAIT))
  `INV_ASSERT(seq_rule_op_stable,
              (lk_rule_op_valid_i && !lk_rule_op_done_o) |=> (lk_rule_op_valid_i && $stable
              (lk_rule_op_i)))

endmodule
