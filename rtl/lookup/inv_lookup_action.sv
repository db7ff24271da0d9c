// =============================================================================
// inv_lookup_action.sv : lookup stages, action RAM and request delay line
// =============================================================================

`include "inv_assert.svh"

module inv_lookup_action
  import inv_pkg::*;
#(
    parameter int unsigned RULE_IDS = NUM_BANKS_DEF * BANK_ENTRIES_DEF + TCAM_ENTRIES_DEF
) (
    input logic clk_i,
    input logic rst_ni,

    // key issue
    input  logic         key_valid_i,
    input  inv_key_req_t key_i,
    output logic         issue_valid_o,
    output inv_key_t     issue_key_o,

    // granted update slots
    input  logic                        slot_gnt_i,
    input  logic                        slot_act_i,
    input  logic        [RULE_ID_W-1:0] slot_rule_i,
    input  inv_action_t                 cmd_action_i,
    output logic                        slot_busy_o,

    // resolve winner and result
    input  inv_bank_hit_t winner_i,
    output logic          result_valid_o,
    output inv_result_t   result_o
);

  localparam int unsigned ACT_ADDR_W = clog2_min1(RULE_IDS);

  // action RAM write data groups
  localparam int unsigned WRITE_GROUP_ADDR_W = 12;
  localparam int unsigned WRITE_GROUPS = ((RULE_IDS - 1) >> WRITE_GROUP_ADDR_W) + 1;
  localparam int unsigned WRITE_GROUP_W = clog2_min1(WRITE_GROUPS);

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

  assign issue_valid_o = issue_valid_q;
  assign issue_key_o   = issue_q.key;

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
      slot_q[1] <= '{valid: slot_gnt_i, act: slot_act_i, rule: slot_rule_i};
      for (int unsigned stage = 2; stage < ACTION_STAGE; stage++) begin
        slot_q[stage] <= slot_q[stage-1];
      end
    end
  end

  for (genvar stage = 1; stage < ACTION_STAGE; stage++) begin : g_slot_valid
    assign slot_valid[stage] = slot_q[stage].valid;
  end

  assign slot_busy_o = |slot_valid;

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
  // Winner carried to the result
  // ===========================================================================
  inv_bank_hit_t [RESULT_STAGE-1:WIN_STAGE+1] win_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q <= '0;
    end else begin
      win_q[WIN_STAGE+1] <= (winner_i.hit && valid_q[WIN_STAGE]) ? winner_i : '0;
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
  logic                         last_write;
  logic                         ram_req_q;
  logic                         ram_we_q;
  logic        [ACT_ADDR_W-1:0] ram_addr_q;
  inv_action_t                  ram_rdata;
  inv_action_t                  action_q;
  inv_action_t                  action_hit_q;

  assign last_slot  = slot_q[ACTION_STAGE-1];
  assign last_write = last_slot.valid && last_slot.act;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req_q  <= 1'b0;
      ram_we_q   <= 1'b0;
      ram_addr_q <= '0;
    end else begin
      ram_req_q <= win_q[ACTION_STAGE-1].hit || last_write;
      ram_we_q  <= last_write;
      if (last_write) begin
        ram_addr_q <= last_slot.rule[ACT_ADDR_W-1:0];
      end else begin
        ram_addr_q <= win_q[ACTION_STAGE-1].rule_id[ACT_ADDR_W-1:0];
      end
    end
  end

  // The write data is registered with the address, in one copy per group of
  // 4,096 actions (16 rows of 256-deep tiles), so that no flop or input
  // drives the data pins of every tile row. A copy holds the action only
  // for a write into its group and is zero otherwise, which also keeps
  // synthesis from merging the copies. This is exact because the command
  // path holds the command's action until its last slot has left this stage.
  logic [WRITE_GROUP_W-1:0]               write_group;
  logic [ WRITE_GROUPS-1:0][ACTION_W-1:0] wdata_q;

  if (WRITE_GROUPS > 1) begin : g_write_group
    assign write_group = WRITE_GROUP_W'(last_slot.rule >> WRITE_GROUP_ADDR_W);
  end else begin : g_one_write_group
    assign write_group = '0;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned group = 0; group < WRITE_GROUPS; group++) begin
      if (last_write && (write_group == WRITE_GROUP_W'(group))) begin
        wdata_q[group] <= cmd_action_i;
      end else begin
        wdata_q[group] <= '0;
      end
    end
  end

  inv_ram_sp #(
      .DEPTH       (RULE_IDS),
      .WIDTH       (ACTION_W),
      .GROUP_ADDR_W(WRITE_GROUP_ADDR_W)
  ) u_action_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req_q),
      .we_i   (ram_we_q),
      .addr_i (ram_addr_q),
      .wdata_i(wdata_q),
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
  // Assertions
  // ===========================================================================
  `INV_ASSERT_INIT(latency_met, 1 + RESULT_STAGE == LOOKUP_LATENCY)
  `INV_ASSERT_INIT(delay_line_deep_enough, KEY_READ < DELAY_DEPTH)

  `INV_ASSERT_NEVER(grant_with_key, slot_gnt_i && issue_valid_q)
  `INV_ASSERT(slot_rule_in_range, (slot_gnt_i && slot_act_i) |-> (32'(slot_rule_i) < RULE_IDS))
  `INV_ASSERT_NEVER(ram_key_and_slot, win_q[ACTION_STAGE-1].hit && last_slot.valid)
  `INV_ASSERT(write_action_held, last_write |=> $stable(cmd_action_i))
  `INV_ASSERT(hit_rule_in_range, winner_i.hit |-> (32'(winner_i.rule_id) < RULE_IDS))
  `INV_ASSERT_KNOWN(result_valid_known, result_valid_o)

endmodule
