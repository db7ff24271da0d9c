// =============================================================================
// tb_gls_stats.sv : gate-level reset and counter test of inv_stats
// =============================================================================

`timescale 1ns / 1ps

module tb_gls_stats;

  // ---------------------------------------------------------------------------
  // Port layout
  // ---------------------------------------------------------------------------
  localparam int RULE_W = 18;
  localparam int LEN_W = 14;
  localparam int FOP_W = 2 + RULE_W + LEN_W;
  localparam int HOP_W = 2 + RULE_W;

  localparam logic [1:0] FOP_HIT = 2'd0;
  localparam logic [1:0] FOP_MISS = 2'd1;
  localparam logic [1:0] HOP_READ = 2'd0;
  localparam logic [1:0] HOP_READ_CLEAR = 2'd1;
  localparam logic [1:0] HOP_CLEAR = 2'd2;

  localparam int PERIOD = 10;
  localparam int WATCHDOG = 5000;
  localparam int RULE = 77;

  logic               clk;
  logic               rst_n;
  logic [        1:0] fop_valid;
  logic [2*FOP_W-1:0] fop;
  logic [        1:0] fop_full;
  logic [        1:0] retire;
  logic               host_valid;
  logic [  HOP_W-1:0] host;
  logic               host_ready;
  logic               host_rsp_valid;
  logic [       63:0] host_packets;
  logic [       63:0] host_bytes;
  logic               scan_valid;
  logic [ RULE_W-1:0] scan_rule;
  logic               scan_ready;
  logic               scan_rsp_valid;
  logic               scan_hit;

  inv_stats u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .fop_valid_i     (fop_valid),
      .fop_i           (fop),
      .fop_full_o      (fop_full),
      .retire_o        (retire),
      .host_valid_i    (host_valid),
      .host_i          (host),
      .host_ready_o    (host_ready),
      .host_rsp_valid_o(host_rsp_valid),
      .host_packets_o  (host_packets),
      .host_bytes_o    (host_bytes),
      .scan_valid_i    (scan_valid),
      .scan_rule_i     (scan_rule),
      .scan_ready_o    (scan_ready),
      .scan_rsp_valid_o(scan_rsp_valid),
      .scan_hit_o      (scan_hit)
  );

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int checks = 0;
  int errors = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  task automatic check_known;
    check(!$isunknown(fop_full), "fop_full_o unknown");
    check(!$isunknown(retire), "retire_o unknown");
    check(!$isunknown(host_ready), "host_ready_o unknown");
    check(!$isunknown(host_rsp_valid), "host_rsp_valid_o unknown");
    check(!$isunknown(scan_ready), "scan_ready_o unknown");
    check(!$isunknown(scan_rsp_valid), "scan_rsp_valid_o unknown");
  endtask

  int retired[2];

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int source = 0; source < 2; source++) begin
        if (retire[source] === 1'b1) retired[source]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  logic [63:0] rsp_packets;
  logic [63:0] rsp_bytes;
  logic        rsp_hit;

  task automatic host_op(input logic [1:0] kind, input int rule, input bit wait_rsp);
    int cycles;
    host_valid <= 1'b1;
    host       <= {kind, RULE_W'(rule)};
    @(posedge clk);
    while (host_ready !== 1'b1) @(posedge clk);
    host_valid <= 1'b0;
    if (wait_rsp) begin
      cycles = 0;
      while (host_rsp_valid !== 1'b1 && cycles < 50) begin
        @(posedge clk);
        cycles++;
      end
      check(host_rsp_valid === 1'b1, "host response");
      rsp_packets = host_packets;
      rsp_bytes   = host_bytes;
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic scan_op(input int rule);
    int cycles;
    scan_valid <= 1'b1;
    scan_rule  <= RULE_W'(rule);
    @(posedge clk);
    while (scan_ready !== 1'b1) @(posedge clk);
    scan_valid <= 1'b0;
    cycles = 0;
    while (scan_rsp_valid !== 1'b1 && cycles < 50) begin
      @(posedge clk);
      cycles++;
    end
    check(scan_rsp_valid === 1'b1, "scan response");
    rsp_hit = scan_hit;
    repeat (4) @(posedge clk);
  endtask

  function automatic logic [FOP_W-1:0] fop_of(input logic [1:0] kind, input int rule,
                                              input int bytes);
    return {kind, RULE_W'(rule), LEN_W'(bytes)};
  endfunction

  task automatic send_fops(input logic [1:0] valid, input logic [FOP_W-1:0] op0,
                           input logic [FOP_W-1:0] op1);
    while (fop_full !== 2'b00) @(posedge clk);
    fop_valid <= valid;
    fop       <= {op1, op0};
    @(posedge clk);
    fop_valid <= 2'b00;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    rst_n      = 1'b0;
    fop_valid  = '0;
    fop        = '0;
    host_valid = 1'b0;
    host       = '0;
    scan_valid = 1'b0;
    scan_rule  = '0;

    // every flop and macro word starts unknown
    repeat (4) @(posedge clk);
    #1 check_known();
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    for (int cycle = 0; cycle < 8; cycle++) begin
      #1 check_known();
      @(posedge clk);
    end

    // zero the rule, then count hits from both sources
    host_op(HOP_CLEAR, RULE, 1'b0);
    send_fops(2'b11, fop_of(FOP_HIT, RULE, 64), fop_of(FOP_HIT, RULE, 100));
    send_fops(2'b11, fop_of(FOP_HIT, RULE, 1500), fop_of(FOP_MISS, RULE + 1, 0));
    send_fops(2'b01, fop_of(FOP_HIT, RULE, 60), '0);
    repeat (20) @(posedge clk);
    check(retired[0] == 3 && retired[1] == 2, "every frame op retired once");

    host_op(HOP_READ, RULE, 1'b1);
    check(rsp_packets == 64'd4, "packet count");
    check(rsp_bytes == 64'd1724, "byte count");

    // hit bit is read and cleared by a scan
    scan_op(RULE);
    check(rsp_hit === 1'b1, "scan sees the hit");
    scan_op(RULE);
    check(rsp_hit === 1'b0, "scan cleared the hit");

    // read-and-clear returns the counts once
    host_op(HOP_READ_CLEAR, RULE, 1'b1);
    check(rsp_packets == 64'd4 && rsp_bytes == 64'd1724, "read-clear counts");
    host_op(HOP_READ, RULE, 1'b1);
    check(rsp_packets == 64'd0 && rsp_bytes == 64'd0, "counts cleared");
    #1 check_known();

    if (errors == 0) begin
      $display("TEST PASSED checks=%0d", checks);
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d of %0d checks failed", errors, checks);
    end
  end

  initial begin
    #(WATCHDOG * PERIOD);
    $display("TEST FAILED");
    $fatal(1, "watchdog expired");
  end

endmodule
