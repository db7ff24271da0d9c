// =============================================================================
// inv_stats_lane.sv : counter lane read-modify-write pipeline
// =============================================================================

`include "inv_assert.svh"

// An op issued in cycle t reads its row in t+1, sees the RAM data in t+2 and
// writes back in t+6. Ops are issued at most every other cycle and always on
// the same cycle parity, so reads and writes never meet on the port. The two
// older ops still in flight are forwarded: the one writing in t+2 at stage 1
// and the one writing in t+4 at stage 3, both from the write stage.
//
// The RAM address, enable and write data come straight from flops, because
// they fan out to every macro of the lane. The read address is therefore
// registered for one cycle before the RAM sees it. The write enable flop
// feeds the RAM only. Stage 1 takes its forward select from a flop of its
// own, compared one stage early, to keep the macro load off that path.
module inv_stats_lane #(
    parameter  int unsigned RULE_IDS = 33280,
    parameter  int unsigned COUNT_W  = 64,
    localparam int unsigned ADDR_W   = inv_pkg::clog2_min1(RULE_IDS),
    localparam int unsigned ROW_W    = 2 * COUNT_W + 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // op issue
    input  logic                      issue_valid_i,
    input  logic                      issue_add_i,
    input  logic                      issue_clear_count_i,
    input  logic                      issue_clear_hit_i,
    input  logic                      issue_respond_i,
    input  logic [        ADDR_W-1:0] issue_rule_i,
    input  logic [inv_pkg::LEN_W-1:0] issue_bytes_i,
    // counter RAM port
    output logic                      ram_req_o,
    output logic                      ram_we_o,
    output logic [        ADDR_W-1:0] ram_addr_o,
    output logic [         ROW_W-1:0] ram_wdata_o,
    input  logic [         ROW_W-1:0] ram_rdata_i,
    // row value before the op, for ops that respond
    output logic                      result_valid_o,
    output logic [         ROW_W-1:0] result_o
);

  localparam int unsigned HALF_W = COUNT_W / 2;
  localparam int unsigned INC_W = (inv_pkg::LEN_W > COUNT_W) ? inv_pkg::LEN_W : COUNT_W;

  typedef struct packed {
    logic [COUNT_W-1:0] packets;
    logic [COUNT_W-1:0] bytes;
    logic               hit;
  } row_t;

  typedef struct packed {
    logic                      add;
    logic                      clear_count;
    logic                      clear_hit;
    logic                      respond;
    logic [ADDR_W-1:0]         rule;
    logic [inv_pkg::LEN_W-1:0] bytes;
  } lop_t;

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================

  logic              p0_valid_q;
  lop_t              p0_op_q;

  logic              p1_valid_q;
  lop_t              p1_op_q;
  logic              p1_fwd_now_q;

  logic              p2_valid_q;
  lop_t              p2_op_q;
  row_t              p2_base_q;
  logic              p2_fwd_q;

  logic              p3_valid_q;
  lop_t              p3_op_q;
  row_t              p3_base_q;
  logic              p3_fwd_q;

  logic              p4_valid_q;
  logic [ADDR_W-1:0] p4_rule_q;
  logic              p4_respond_q;
  logic              p4_clear_count_q;
  row_t              p4_base_q;
  logic [  HALF_W:0] p4_packets_lo_q;
  logic [  HALF_W:0] p4_bytes_lo_q;
  logic [HALF_W-1:0] p4_bytes_inc_hi_q;
  logic              p4_hit_q;

  logic              p5_valid_q;
  logic [ADDR_W-1:0] p5_rule_q;
  row_t              p5_row_q;

  logic              ram_req_q;
  logic [ADDR_W-1:0] ram_addr_q;

  lop_t              issue_op;
  row_t              ram_row;
  row_t              stage1_base;
  logic              stage1_fwd_now;
  logic              stage1_fwd_later;
  row_t              stage3_base;
  logic [ INC_W-1:0] bytes_inc;
  logic [  HALF_W:0] packets_lo_sum;
  logic [  HALF_W:0] bytes_lo_sum;
  logic [HALF_W-1:0] packets_hi_sum;
  logic [HALF_W-1:0] bytes_hi_sum;
  row_t              stage4_row;

  assign issue_op = '{
          add: issue_add_i,
          clear_count: issue_clear_count_i,
          clear_hit: issue_clear_hit_i,
          respond: issue_respond_i,
          rule: issue_rule_i,
          bytes: issue_bytes_i
      };

  assign ram_row = row_t'(ram_rdata_i);

  // ===========================================================================
  // Stage 1: RAM data, forward from the op writing now
  // ===========================================================================

  assign stage1_fwd_now = p1_fwd_now_q;
  assign stage1_fwd_later = p3_valid_q && (p3_op_q.rule == p1_op_q.rule);
  assign stage1_base = stage1_fwd_now ? p5_row_q : ram_row;

  // ===========================================================================
  // Stage 3: forward from the op writing now, add the low halves
  // ===========================================================================

  assign stage3_base = p3_fwd_q ? p5_row_q : p3_base_q;
  assign bytes_inc = INC_W'(p3_op_q.bytes);

  assign packets_lo_sum = {1'b0, stage3_base.packets[HALF_W-1:0]} + (HALF_W + 1)'(p3_op_q.add);
  assign bytes_lo_sum   = {1'b0, stage3_base.bytes[HALF_W-1:0]}
                        + (HALF_W + 1)'(p3_op_q.add ? bytes_inc[HALF_W-1:0] : '0);

  // ===========================================================================
  // Stage 4: add the high halves with the carries
  // ===========================================================================

  assign packets_hi_sum = p4_base_q.packets[COUNT_W-1:HALF_W] + HALF_W'(p4_packets_lo_q[HALF_W]);
  assign bytes_hi_sum   = p4_base_q.bytes[COUNT_W-1:HALF_W] + p4_bytes_inc_hi_q
                        + HALF_W'(p4_bytes_lo_q[HALF_W]);

  always_comb begin
    stage4_row.packets = {packets_hi_sum, p4_packets_lo_q[HALF_W-1:0]};
    stage4_row.bytes   = {bytes_hi_sum, p4_bytes_lo_q[HALF_W-1:0]};
    stage4_row.hit     = p4_hit_q;
    if (p4_clear_count_q) begin
      stage4_row.packets = '0;
      stage4_row.bytes   = '0;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q <= 1'b0;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
      p5_valid_q <= 1'b0;
      ram_req_q  <= 1'b0;
    end else begin
      p0_valid_q <= issue_valid_i;
      p1_valid_q <= p0_valid_q;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
      p4_valid_q <= p3_valid_q;
      p5_valid_q <= p4_valid_q;
      ram_req_q  <= issue_valid_i || p4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    p0_op_q           <= issue_op;
    ram_addr_q        <= p4_valid_q ? p4_rule_q : issue_rule_i;

    p1_op_q           <= p0_op_q;
    p1_fwd_now_q      <= p4_valid_q && (p4_rule_q == p0_op_q.rule);

    p2_op_q           <= p1_op_q;
    p2_base_q         <= stage1_base;
    p2_fwd_q          <= stage1_fwd_later;

    p3_op_q           <= p2_op_q;
    p3_base_q         <= p2_base_q;
    p3_fwd_q          <= p2_fwd_q;

    p4_rule_q         <= p3_op_q.rule;
    p4_respond_q      <= p3_op_q.respond;
    p4_clear_count_q  <= p3_op_q.clear_count;
    p4_base_q         <= stage3_base;
    p4_packets_lo_q   <= packets_lo_sum;
    p4_bytes_lo_q     <= bytes_lo_sum;
    p4_bytes_inc_hi_q <= p3_op_q.add ? bytes_inc[COUNT_W-1:HALF_W] : '0;
    p4_hit_q          <= !p3_op_q.clear_hit && (stage3_base.hit || p3_op_q.add);

    p5_rule_q         <= p4_rule_q;
    p5_row_q          <= stage4_row;
  end

  // ===========================================================================
  // RAM port and result
  // ===========================================================================

  assign ram_req_o      = ram_req_q;
  assign ram_we_o       = p5_valid_q;
  assign ram_addr_o     = ram_addr_q;
  assign ram_wdata_o    = ROW_W'(p5_row_q);

  assign result_valid_o = p4_valid_q && p4_respond_q;
  assign result_o       = ROW_W'(p4_base_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `INV_ASSERT_INIT(lane_count_even, (COUNT_W % 2 == 0) && (COUNT_W >= 2))
  `INV_ASSERT_NEVER(lane_issue_parity, issue_valid_i && (p0_valid_q || p2_valid_q || p4_valid_q))
  `INV_ASSERT(lane_write_address, p5_valid_q |-> (ram_addr_q == p5_rule_q))
  `INV_ASSERT(lane_forward_now,
              p1_valid_q |-> (p1_fwd_now_q == (p5_valid_q && (p5_rule_q == p1_op_q.rule))))
  `INV_ASSERT(lane_rule_in_range, issue_valid_i |-> (32'(issue_rule_i) < RULE_IDS))

endmodule
