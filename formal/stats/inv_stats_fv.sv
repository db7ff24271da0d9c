// =============================================================================
// inv_stats_fv.sv : counter lane harness, no increment is lost
// =============================================================================

// A shadow copy of every row is updated in issue order. Each op carries the
// shadow value before and after it down a pipeline as long as the lane's, so
// the row the lane writes back and the value it answers with are compared
// with the shadow. Rows are checked from their first clear on, because the
// RAM starts with any contents.
module inv_stats_fv #(
    parameter  int unsigned RULE_IDS = 4,
    parameter  int unsigned COUNT_W  = 8,
    localparam int unsigned ADDR_W   = (RULE_IDS <= 1) ? 1 : $clog2(RULE_IDS),
    localparam int unsigned ROW_W    = 2 * COUNT_W + 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      op_valid_i,
    input  logic [               2:0] op_kind_i,
    input  logic [        ADDR_W-1:0] op_rule_i,
    input  logic [inv_pkg::LEN_W-1:0] op_bytes_i,
    output logic                      check_o
);

  localparam int unsigned LANE_LAT = 6;

  // op kinds
  localparam logic [2:0] KIND_ADD = 3'd0;
  localparam logic [2:0] KIND_READ = 3'd1;
  localparam logic [2:0] KIND_READ_CLEAR = 3'd2;
  localparam logic [2:0] KIND_CLEAR = 3'd3;
  localparam logic [2:0] KIND_SCAN = 3'd4;

  typedef struct packed {
    logic [COUNT_W-1:0] packets;
    logic [COUNT_W-1:0] bytes;
    logic               hit;
  } row_t;

  typedef struct packed {
    logic              known_before;
    logic              known_after;
    logic              respond;
    logic [ADDR_W-1:0] rule;
    row_t              row_before;
    row_t              row_after;
  } expect_t;

  // ===========================================================================
  // Legal issue: one parity, in range
  // ===========================================================================

  logic phase_q;
  logic issue;
  logic add;
  logic clear_count;
  logic clear_hit;
  logic respond;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  assign issue       = op_valid_i && !phase_q && (32'(op_rule_i) < RULE_IDS);
  assign add         = !(op_kind_i inside {KIND_READ, KIND_READ_CLEAR, KIND_CLEAR, KIND_SCAN});
  assign clear_count = op_kind_i inside {KIND_READ_CLEAR, KIND_CLEAR};
  assign clear_hit   = op_kind_i inside {KIND_CLEAR, KIND_SCAN};
  assign respond     = !add;

  // ===========================================================================
  // Lane and its RAM
  // ===========================================================================

  logic              ram_req;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [ ROW_W-1:0] ram_wdata;
  logic [ ROW_W-1:0] ram_rdata;
  logic              result_valid;
  logic [ ROW_W-1:0] result;

  inv_stats_lane #(
      .RULE_IDS(RULE_IDS),
      .COUNT_W (COUNT_W)
  ) u_lane (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .issue_valid_i      (issue),
      .issue_add_i        (add),
      .issue_clear_count_i(clear_count),
      .issue_clear_hit_i  (clear_hit),
      .issue_respond_i    (respond),
      .issue_rule_i       (op_rule_i),
      .issue_bytes_i      (op_bytes_i),
      .ram_req_o          (ram_req),
      .ram_we_o           (ram_we),
      .ram_addr_o         (ram_addr),
      .ram_wdata_o        (ram_wdata),
      .ram_rdata_i        (ram_rdata),
      .result_valid_o     (result_valid),
      .result_o           (result)
  );

  inv_ram_sp #(
      .DEPTH(RULE_IDS),
      .WIDTH(ROW_W)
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
  // Shadow rows, updated in issue order
  // ===========================================================================

  row_t                shadow_q      [RULE_IDS];
  logic [RULE_IDS-1:0] known_q;
  row_t                shadow_before;
  row_t                shadow_after;
  logic [ COUNT_W-1:0] bytes_inc;

  assign shadow_before = shadow_q[op_rule_i];
  assign bytes_inc     = COUNT_W'(op_bytes_i);

  always_comb begin
    shadow_after = shadow_before;
    if (add) begin
      shadow_after.packets = shadow_before.packets + 1'b1;
      shadow_after.bytes   = shadow_before.bytes + bytes_inc;
      shadow_after.hit     = 1'b1;
    end
    if (clear_count) begin
      shadow_after.packets = '0;
      shadow_after.bytes   = '0;
    end
    if (clear_hit) begin
      shadow_after.hit = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
    end else if (issue && (op_kind_i == KIND_CLEAR)) begin
      known_q[op_rule_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      shadow_q[op_rule_i] <= shadow_after;
    end
  end

  // ===========================================================================
  // Expected values, aligned with the lane
  // ===========================================================================

  logic    [LANE_LAT:1] expect_valid_q;
  expect_t              expect_q       [1:LANE_LAT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[LANE_LAT-1:1], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    expect_q[1] <= '{
        known_before: known_q[op_rule_i],
        known_after: known_q[op_rule_i] || (op_kind_i == KIND_CLEAR),
        respond: respond,
        rule: op_rule_i,
        row_before: shadow_before,
        row_after: shadow_after
    };
    for (int unsigned stage = 2; stage <= LANE_LAT; stage++) begin
      expect_q[stage] <= expect_q[stage-1];
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic write_due;
  logic write_ok;
  logic result_due;
  logic result_ok;

  // the write-back of every op holds every increment issued before it
  assign write_due = expect_valid_q[LANE_LAT] && expect_q[LANE_LAT].known_after;
  assign write_ok  = ram_we && (ram_addr == expect_q[LANE_LAT].rule)
                  && (ram_wdata == ROW_W'(expect_q[LANE_LAT].row_after));

  // a read answers with the row as it stood when the read was issued
  assign result_due = expect_valid_q[LANE_LAT-1] && expect_q[LANE_LAT-1].respond
                   && expect_q[LANE_LAT-1].known_before;
  assign result_ok = result_valid && (result == ROW_W'(expect_q[LANE_LAT-1].row_before));

  assign check_o = write_due || result_due;

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      if (write_due) begin
        assert (write_ok);
      end
      if (result_due) begin
        assert (result_ok);
      end
      assert (ram_we == expect_valid_q[LANE_LAT]);
      assert (result_valid == (expect_valid_q[LANE_LAT-1] && expect_q[LANE_LAT-1].respond));
    end
  end
`else
  fv_write_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_due |-> write_ok);
  fv_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_due |-> result_ok);
  fv_write_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_we == expect_valid_q[LANE_LAT]);
`endif

endmodule
