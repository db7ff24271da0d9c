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
  localparam int unsigned ACT_ADDR_W = clog2_min1(RULE_IDS);

  // ===========================================================================
  // Stage map, in cycles after the key reaches the sub-units
  // ===========================================================================
  // The resolve winner appears one cycle after the ternary winner. It is
  // registered once more before the action RAM, whose read data is also
  // registered twice, to give the tiled macro array a full cycle on each side.
  localparam int unsigned WIN_STAGE = TCAM_LAT + 1;
  localparam int unsigned ACTION_STAGE = WIN_STAGE + 2;
  localparam int unsigned RESULT_STAGE = ACTION_STAGE + 4;
  localparam int unsigned KEY_READ = ACTION_STAGE + 2;

  localparam int unsigned DELAY_DEPTH = 32;
  localparam int unsigned DELAY_ADDR_W = $clog2(DELAY_DEPTH);
  localparam int unsigned REQ_W = $bits(inv_key_req_t);

  // ===========================================================================
  // Issue register
  // ===========================================================================
  logic         issue_valid_q;
  inv_key_req_t issue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= key_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (key_valid_i) begin
      issue_q <= key_i;
    end
  end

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

  inv_cmd_t                      cmd_q;

  inv_exact_path #(
      .NUM_BANKS   (NUM_BANKS),
      .BANK_ENTRIES(BANK_ENTRIES),
      .RULE_IDS    (RULE_IDS)
  ) u_exact (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ready_o        (exact_ready),
      .key_valid_i    (issue_valid_q),
      .key_i          (issue_q.key),
      .hit_o          (exact_hit),
      .cmd_valid_i    (exact_cmd_valid),
      .cmd_i          (cmd_q),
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
      .key_valid_i    (issue_valid_q),
      .key_i          (issue_q.key),
      .hit_o          (tcam_hit),
      .cmd_valid_i    (tcam_cmd_valid),
      .cmd_i          (cmd_q),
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

  assign ready_o = exact_ready && tcam_ready;

  // ===========================================================================
  // Slot grants
  // ===========================================================================
  // Only the active engine requests. Exact wins a collision so that the two
  // grants stay exclusive even if that rule is broken.
  logic                 slot_gnt;
  logic                 slot_act;
  logic [RULE_ID_W-1:0] slot_rule;
  logic                 slot_drain;

  assign exact_slot_gnt = exact_slot_req && !issue_valid_q;
  assign tcam_slot_gnt  = tcam_slot_req && !issue_valid_q && !exact_slot_req;
  assign slot_gnt       = exact_slot_gnt || tcam_slot_gnt;

  always_comb begin
    if (exact_slot_gnt) begin
      slot_act   = exact_slot_act;
      slot_rule  = exact_slot_rule;
      slot_drain = exact_slot_drain;
    end else begin
      slot_act   = tcam_slot_gnt && tcam_slot_act;
      slot_rule  = tcam_slot_rule;
      slot_drain = tcam_slot_gnt && tcam_slot_drain;
    end
  end

  // ===========================================================================
  // Slot pipeline
  // ===========================================================================
  typedef struct packed {
    logic                 valid;
    logic                 act;
    logic [RULE_ID_W-1:0] rule;
  } slot_stage_t;

  slot_stage_t [ACTION_STAGE-1:1] slot_q;
  logic        [ACTION_STAGE-1:1] slot_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q[1] <= '{valid: slot_gnt, act: slot_act, rule: slot_rule};
      for (int unsigned stage = 2; stage < ACTION_STAGE; stage++) begin
        slot_q[stage] <= slot_q[stage-1];
      end
    end
  end

  for (genvar stage = 1; stage < ACTION_STAGE; stage++) begin : g_slot_valid
    assign slot_valid[stage] = slot_q[stage].valid;
  end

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
      .issue_src_i(key_i.src),
      .retire_i   (retire_i),
      .drain_i    (slot_drain),
      .busy_o     (drain_busy)
  );

  // ===========================================================================
  // Key valid pipeline
  // ===========================================================================
  logic [RESULT_STAGE-1:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[RESULT_STAGE-2:1], issue_valid_q};
    end
  end

  // ===========================================================================
  // Resolve
  // ===========================================================================
  inv_bank_hit_t                 winner;
  inv_bank_hit_t                 tcam_rule_hit;
  logic          [NUM_BANKS-1:0] exact_hit_any;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_hit_any
    assign exact_hit_any[bank] = exact_hit[bank].hit;
  end

  inv_resolve #(
      .NUM_BANKS(NUM_BANKS)
  ) u_resolve (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .bank_hit_i(exact_hit),
      .tcam_hit_i(tcam_rule_hit),
      .winner_o  (winner)
  );

  assign tcam_rule_hit = '{hit: tcam_hit.hit, rule_id: tcam_hit.rule_id, prio: tcam_hit.prio};

  // winner carried to the result
  inv_bank_hit_t [RESULT_STAGE-1:WIN_STAGE+1] win_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q <= '0;
    end else begin
      win_q[WIN_STAGE+1] <= (winner.hit && valid_q[WIN_STAGE]) ? winner : '0;
      for (int unsigned stage = WIN_STAGE + 2; stage < RESULT_STAGE; stage++) begin
        win_q[stage] <= win_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Action RAM
  // ===========================================================================
  // Keys read and slots write in the same stage, so a rule's match change
  // and its action change take effect for the same keys.
  slot_stage_t                  last_slot;
  logic                         ram_req_q;
  logic                         ram_we_q;
  logic        [ACT_ADDR_W-1:0] ram_addr_q;
  inv_action_t                  ram_rdata;
  inv_action_t                  action_q;
  inv_action_t                  action_hit_q;

  assign last_slot = slot_q[ACTION_STAGE-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req_q  <= 1'b0;
      ram_we_q   <= 1'b0;
      ram_addr_q <= '0;
    end else begin
      ram_req_q <= win_q[ACTION_STAGE-1].hit || (last_slot.valid && last_slot.act);
      ram_we_q  <= last_slot.valid && last_slot.act;
      if (last_slot.valid && last_slot.act) begin
        ram_addr_q <= ACT_ADDR_W'(last_slot.rule);
      end else begin
        ram_addr_q <= ACT_ADDR_W'(win_q[ACTION_STAGE-1].rule_id);
      end
    end
  end

  inv_ram_sp #(
      .DEPTH(RULE_IDS),
      .WIDTH(ACTION_W)
  ) u_action_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req_q),
      .we_i   (ram_we_q),
      .addr_i (ram_addr_q),
      .wdata_i(cmd_q.action),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i) begin
    action_q     <= ram_rdata;
    action_hit_q <= win_q[ACTION_STAGE+2].hit ? action_q : '0;
  end

  // ===========================================================================
  // Request delay line
  // ===========================================================================
  // A free-running pointer writes each issued request and reads it back
  // KEY_READ cycles later, in time for the result register.
  logic         [DELAY_ADDR_W-1:0] delay_ptr_q;
  inv_key_req_t                    delay_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_ptr_q <= '0;
    end else begin
      delay_ptr_q <= delay_ptr_q + 1'b1;
    end
  end

  inv_ram_1r1w #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH(REQ_W)
  ) u_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (issue_valid_q),
      .waddr_i(delay_ptr_q),
      .wdata_i(issue_q),
      .re_i   (valid_q[KEY_READ]),
      .raddr_i(delay_ptr_q - DELAY_ADDR_W'(KEY_READ)),
      .rdata_o(delay_rdata)
  );

  // ===========================================================================
  // Result
  // ===========================================================================
  logic        result_valid_q;
  inv_result_t result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= valid_q[RESULT_STAGE-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[RESULT_STAGE-1]) begin
      result_q.src     <= delay_rdata.src;
      result_q.seq     <= delay_rdata.seq;
      result_q.meta    <= delay_rdata.meta;
      result_q.key     <= delay_rdata.key;
      result_q.hit     <= win_q[RESULT_STAGE-1].hit;
      result_q.rule_id <= win_q[RESULT_STAGE-1].rule_id;
      result_q.prio    <= win_q[RESULT_STAGE-1].prio;
      result_q.action  <= action_hit_q;
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_o       = result_q;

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
  assign slots_pending = slot_gnt || (|slot_valid);
  assign complete      = done_q && !slots_pending && !drain_busy;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      cmd_q <= cmd_i;
    end
  end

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
      if (exact_run_q && exact_done) begin
        exact_run_q <= 1'b0;
        done_q      <= 1'b1;
        status_q    <= exact_status;
        data_q      <= exact_data;
      end
      if (tcam_run_q && tcam_done) begin
        tcam_run_q <= 1'b0;
        done_q     <= 1'b1;
        status_q   <= tcam_status;
        data_q     <= tcam_data;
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

  assign exact_cmd_valid    = exact_run_q;
  assign tcam_cmd_valid     = tcam_run_q;
  assign cpl_valid_o        = cpl_valid_q;
  assign cpl_o              = cpl_q;

  // ===========================================================================
  // Rule ops of the active engine
  // ===========================================================================
  assign rule_op_valid_o    = sel_tcam_q ? tcam_rule_op_valid : exact_rule_op_valid;
  assign rule_op_o          = sel_tcam_q ? tcam_rule_op : exact_rule_op;
  assign exact_rule_op_done = rule_op_done_i && !sel_tcam_q;
  assign tcam_rule_op_done  = rule_op_done_i && sel_tcam_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_INIT(latency_met, 1 + RESULT_STAGE == LOOKUP_LATENCY)
  `INV_ASSERT_INIT(delay_line_deep_enough, KEY_READ < DELAY_DEPTH)
  `INV_ASSERT_INIT(sources_in_range, (NUM_SRCS >= 1) && (NUM_SRCS <= (1 << SRC_W)))

  // commands
  `INV_ASSERT_NEVER(one_active_command, accept && active_q)
  `INV_ASSERT_NEVER(one_engine_running, exact_run_q && tcam_run_q)
  `INV_ASSERT_NEVER(done_while_idle_exact, exact_done && !exact_run_q)
  `INV_ASSERT_NEVER(done_while_idle_tcam, tcam_done && !tcam_run_q)
  `INV_ASSERT_NEVER(slot_after_done, done_q && (exact_slot_req || tcam_slot_req))
  `INV_ASSERT(cpl_only_when_active, cpl_valid_q |-> !active_q)
  `INV_ASSERT_KNOWN(cmd_ready_known, cmd_ready_o)
  `INV_ASSERT_KNOWN(cpl_valid_known, cpl_valid_o)

  // slots and rule ops
  `INV_ASSERT_NEVER(grant_with_key, slot_gnt && issue_valid_q)
  `INV_ASSERT_NEVER(one_slot_request, exact_slot_req && tcam_slot_req)
  `INV_ASSERT_NEVER(
      slot_request_other_engine,
      (exact_slot_req && sel_tcam_q && active_q) || (tcam_slot_req && !sel_tcam_q && active_q))
  `INV_ASSERT_NEVER(rule_op_other_engine,
                    (exact_rule_op_valid && sel_tcam_q) || (tcam_rule_op_valid && !sel_tcam_q))
  `INV_ASSERT(rule_op_in_command, rule_op_valid_o |-> active_q)
  `INV_ASSERT(slot_rule_in_range, (slot_gnt && slot_act) |-> (32'(slot_rule) < RULE_IDS))

  // pipeline
  `INV_ASSERT_NEVER(ram_key_and_slot, win_q[ACTION_STAGE-1].hit && last_slot.valid)
  `INV_ASSERT(exact_hit_needs_key, (|exact_hit_any) |-> valid_q[EXACT_LAT])
  `INV_ASSERT(tcam_hit_needs_key, tcam_hit.hit |-> valid_q[TCAM_LAT])
  `INV_ASSERT(tcam_slot_in_range, tcam_hit.hit |-> (32'(tcam_hit.slot) < TCAM_ENTRIES))
  `INV_ASSERT(hit_rule_in_range, winner.hit |-> (32'(winner.rule_id) < RULE_IDS))
  `INV_ASSERT(key_after_ready, key_valid_i |-> ready_o)
  `INV_ASSERT_KNOWN(key_valid_known, key_valid_i)
  `INV_ASSERT_KNOWN(result_valid_known, result_valid_o)

endmodule
