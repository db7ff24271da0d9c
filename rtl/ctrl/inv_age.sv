// =============================================================================
// inv_age.sv : per-rule idle timeout, scanner and expiry events
// =============================================================================

`include "inv_assert.svh"

// Command ops and scan updates share one read-modify-write pipeline on the
// age RAM. An op reads in an even cycle t and writes in t+3; the op writing
// in t+1 is forwarded into the op reading in t.
module inv_age
  import inv_pkg::*;
#(
    parameter  int unsigned RULE_IDS = 33280,
    localparam int unsigned ADDR_W   = inv_pkg::clog2_min1(RULE_IDS)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    output logic                         ready_o,
    input  logic         [         31:0] tick_i,
    input  logic                         op_valid_i,
    input  inv_rule_op_t                 op_i,
    output logic                         op_ready_o,
    output logic                         op_done_o,
    output logic                         scan_valid_o,
    output logic         [RULE_ID_W-1:0] scan_rule_o,
    input  logic                         scan_ready_i,
    input  logic                         scan_rsp_valid_i,
    input  logic                         scan_hit_i,
    output logic                         evt_valid_o,
    output inv_evt_t                     evt_o,
    input  logic                         evt_ready_i
);

  localparam int unsigned SCAN_DEPTH = 8;
  localparam int unsigned SCAN_CNT_W = $clog2(SCAN_DEPTH + 1);
  localparam int unsigned FIFO_CNT_W = $clog2(SCAN_DEPTH + 3) + 1;
  localparam logic [TIMEOUT_W-1:0] IDLE_MAX = '1;

  typedef struct packed {
    logic                 active;
    logic                 reported;
    logic [TIMEOUT_W-1:0] timeout;
    logic [TIMEOUT_W-1:0] idle;
  } age_row_t;

  localparam int unsigned AGE_ROW_W = $bits(age_row_t);

  typedef struct packed {
    logic                 scan;
    logic                 hit;
    inv_rule_op_e         kind;
    logic [ADDR_W-1:0]    rule;
    logic [TIMEOUT_W-1:0] timeout;
  } age_op_t;

  // ===========================================================================
  // Phase and initialization sweep
  // ===========================================================================

  logic              phase_q;
  logic              init_q;
  logic [ADDR_W-1:0] init_addr_q;
  logic              ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= 1'b0;
      init_q      <= 1'b1;
      init_addr_q <= '0;
      ready_q     <= 1'b0;
    end else begin
      phase_q <= !phase_q;
      if (init_q) begin
        init_addr_q <= init_addr_q + 1'b1;
        if (32'(init_addr_q) == RULE_IDS - 1) begin
          init_q  <= 1'b0;
          ready_q <= 1'b1;
        end
      end
    end
  end

  assign ready_o = ready_q;

  // ===========================================================================
  // Tick counter and pass control
  // ===========================================================================

  logic [      31:0] tick_count_q;
  logic [      31:0] tick_last_q;
  logic              tick;
  logic              pass_active_q;
  logic [ADDR_W-1:0] scan_addr_q;
  logic              scan_accept;
  logic              scan_last;

  // Compare against tick_i - 1 from a register, so the compare and the
  // increment of the counter run side by side.
  assign tick = ready_q && (tick_last_q != '1) && (tick_count_q >= tick_last_q);

  assign scan_accept = scan_valid_o && scan_ready_i;
  assign scan_last = 32'(scan_addr_q) == RULE_IDS - 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q  <= '0;
      tick_last_q   <= '1;
      pass_active_q <= 1'b0;
      scan_addr_q   <= '0;
    end else begin
      tick_last_q <= tick_i - 32'd1;
      if (tick_i == '0 || tick) begin
        tick_count_q <= '0;
      end else begin
        tick_count_q <= tick_count_q + 32'd1;
      end

      // a tick that comes while a pass is running is skipped
      if (scan_accept) begin
        scan_addr_q <= scan_last ? '0 : scan_addr_q + 1'b1;
      end
      if (scan_accept && scan_last) begin
        pass_active_q <= 1'b0;
      end else if (tick) begin
        pass_active_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Scan requests and responses
  // ===========================================================================

  logic [SCAN_CNT_W-1:0] scan_outstanding_q;
  logic                  scan_issue;
  logic                  rule_head_valid;
  logic [    ADDR_W-1:0] rule_head;
  logic                  hit_head_valid;
  logic                  hit_head;
  logic                  rule_fifo_full;
  logic                  hit_fifo_full;
  logic [FIFO_CNT_W-1:0] rule_fifo_count;
  logic [FIFO_CNT_W-1:0] hit_fifo_count;

  assign scan_valid_o = pass_active_q && (32'(scan_outstanding_q) < SCAN_DEPTH);
  always_comb begin
    scan_rule_o             = '0;
    scan_rule_o[ADDR_W-1:0] = scan_addr_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_outstanding_q <= '0;
    end else begin
      scan_outstanding_q <= scan_outstanding_q + SCAN_CNT_W'(scan_accept) - SCAN_CNT_W'(scan_issue);
    end
  end

  inv_fifo #(
      .DEPTH(SCAN_DEPTH),
      .WIDTH(ADDR_W)
  ) u_rule_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (scan_accept),
      .wdata_i(scan_addr_q),
      .full_o (rule_fifo_full),
      .pop_i  (scan_issue),
      .valid_o(rule_head_valid),
      .rdata_o(rule_head),
      .count_o(rule_fifo_count)
  );

  inv_fifo #(
      .DEPTH(SCAN_DEPTH),
      .WIDTH(1)
  ) u_hit_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (scan_rsp_valid_i),
      .wdata_i(scan_hit_i),
      .full_o (hit_fifo_full),
      .pop_i  (scan_issue),
      .valid_o(hit_head_valid),
      .rdata_o(hit_head),
      .count_o(hit_fifo_count)
  );

  // ===========================================================================
  // Issue: command ops before scan updates, reads on even cycles
  // ===========================================================================

  logic    issue_slot;
  logic    op_issue;
  logic    issue_valid;
  age_op_t issue_op;

  assign issue_slot = ready_q && !phase_q;
  assign op_ready_o = issue_slot;
  assign op_issue = op_valid_i && issue_slot;
  assign scan_issue = issue_slot && !op_valid_i && rule_head_valid && hit_head_valid;
  assign issue_valid = op_issue || scan_issue;

  always_comb begin
    issue_op = '0;
    if (op_valid_i) begin
      issue_op.kind    = op_i.kind;
      issue_op.rule    = op_i.rule_id[ADDR_W-1:0];
      issue_op.timeout = op_i.timeout;
    end else begin
      issue_op.scan = 1'b1;
      issue_op.hit  = hit_head;
      issue_op.rule = rule_head;
    end
  end

  // ===========================================================================
  // Read-modify-write pipeline
  // ===========================================================================

  logic                     p1_valid_q;
  age_op_t                  p1_op_q;
  logic                     p2_valid_q;
  age_op_t                  p2_op_q;
  age_row_t                 p2_base_q;
  logic                     p3_valid_q;
  logic                     p3_scan_q;
  logic     [   ADDR_W-1:0] p3_rule_q;
  age_row_t                 p3_row_q;
  logic                     p3_expire_q;

  logic     [AGE_ROW_W-1:0] ram_rdata;
  age_row_t                 stage1_base;
  age_row_t                 stage2_row;
  logic                     stage2_expire;
  logic     [TIMEOUT_W-1:0] idle_next;
  age_row_t                 write_row;
  logic                     evt_taken;

  // the event is offered once; the rule is marked reported only if taken
  assign evt_taken = p3_valid_q && p3_expire_q && evt_ready_i;

  always_comb begin
    write_row = p3_row_q;
    if (evt_taken) begin
      write_row.reported = 1'b1;
    end
  end

  assign stage1_base = (p3_valid_q && (p3_rule_q == p1_op_q.rule)) ? write_row
                                                                      : age_row_t'(ram_rdata);

  assign idle_next = (p2_op_q.hit) ? '0
                   : (p2_base_q.idle == IDLE_MAX) ? IDLE_MAX
                   : p2_base_q.idle + 1'b1;

  always_comb begin
    stage2_row    = p2_base_q;
    stage2_expire = 1'b0;
    if (p2_op_q.scan) begin
      stage2_row.idle = idle_next;
      stage2_expire   = p2_base_q.active && !p2_base_q.reported && (p2_base_q.timeout != '0)
                     && (idle_next >= p2_base_q.timeout);
    end else begin
      case (p2_op_q.kind)
        RULE_PREP: begin
          stage2_row.active   = 1'b1;
          stage2_row.reported = 1'b0;
          stage2_row.timeout  = p2_op_q.timeout;
          stage2_row.idle     = '0;
        end
        RULE_TIMEOUT: begin
          stage2_row.reported = 1'b0;
          stage2_row.timeout  = p2_op_q.timeout;
          stage2_row.idle     = '0;
        end
        RULE_DEACTIVATE: begin
          stage2_row.active = 1'b0;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= issue_valid;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    p1_op_q     <= issue_op;
    p2_op_q     <= p1_op_q;
    p2_base_q   <= stage1_base;
    p3_scan_q   <= p2_op_q.scan;
    p3_rule_q   <= p2_op_q.rule;
    p3_row_q    <= stage2_row;
    p3_expire_q <= stage2_expire;
  end

  // ===========================================================================
  // Age RAM
  // ===========================================================================

  logic                 ram_req;
  logic                 ram_we;
  logic [   ADDR_W-1:0] ram_addr;
  logic [AGE_ROW_W-1:0] ram_wdata;

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = issue_op.rule;
    ram_wdata = AGE_ROW_W'(write_row);
    if (init_q) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = init_addr_q;
      ram_wdata = '0;
    end else if (p3_valid_q) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = p3_rule_q;
    end else if (issue_valid) begin
      ram_req = 1'b1;
    end
  end

  inv_ram_sp #(
      .DEPTH(RULE_IDS),
      .WIDTH(AGE_ROW_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign op_done_o   = p3_valid_q && !p3_scan_q;
  assign evt_valid_o = p3_valid_q && p3_expire_q;

  always_comb begin
    evt_o                     = '0;
    evt_o.kind                = EVT_EXPIRY;
    evt_o.rule_id[ADDR_W-1:0] = p3_rule_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `INV_ASSERT_NEVER(age_issue_meets_write, issue_valid && p3_valid_q)
  `INV_ASSERT_NEVER(age_issue_in_init, issue_valid && init_q)
  `INV_ASSERT_NEVER(age_rule_fifo_overflow, scan_accept && rule_fifo_full)
  `INV_ASSERT_NEVER(age_hit_fifo_overflow, scan_rsp_valid_i && hit_fifo_full)
  `INV_ASSERT(age_rule_fifo_count, rule_fifo_count == FIFO_CNT_W'(scan_outstanding_q))
  `INV_ASSERT(age_hit_fifo_count, 32'(hit_fifo_count) <= 32'(scan_outstanding_q))
  `INV_ASSERT(age_op_rule_in_range, op_valid_i |-> (32'(op_i.rule_id) < RULE_IDS))
  `INV_ASSERT(age_op_stable, (op_valid_i && !op_ready_o) |=> (op_valid_i && $stable(op_i)))
  `INV_ASSERT(age_scan_stable, (scan_valid_o && !scan_ready_i) |=> (scan_valid_o && $stable
                               (scan_rule_o)))

endmodule
