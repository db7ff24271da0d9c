// =============================================================================
// tb_gls_fce_lookup.sv : gate-level reset test of inv_fce_lookup
// =============================================================================

`timescale 1ns / 1ps

module tb_gls_fce_lookup;
  import inv_pkg::*;
  import inv_reg_pkg::*;

  localparam int PERIOD = 10;
  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 200;
  localparam int WATCHDOG = 100;

  logic                 clk;
  logic                 rst_n;

  logic                 key_valid;
  logic                 key_ready;
  logic                 res_valid;
  logic                 res_hit;
  logic [RULE_ID_W-1:0] res_rule_id;
  logic [   PRIO_W-1:0] res_prio;
  logic [ ACTION_W-1:0] res_action;
  logic [   META_W-1:0] res_meta;

  logic                 awvalid;
  logic                 awready;
  logic                 wvalid;
  logic                 wready;
  logic                 bvalid;
  logic [          1:0] bresp;
  logic                 arvalid;
  logic                 arready;
  logic [   ADDR_W-1:0] araddr;
  logic                 rvalid;
  logic [         31:0] rdata;
  logic [          1:0] rresp;
  logic                 irq;

  inv_fce_lookup u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .key_valid_i     (key_valid),
      .key_ready_o     (key_ready),
      .key_i           ('0),
      .key_meta_i      ('0),
      .key_len_i       ('0),
      .res_valid_o     (res_valid),
      .res_hit_o       (res_hit),
      .res_rule_id_o   (res_rule_id),
      .res_prio_o      (res_prio),
      .res_action_o    (res_action),
      .res_meta_o      (res_meta),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_awaddr_i ('0),
      .s_axil_awprot_i ('0),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_wdata_i  ('0),
      .s_axil_wstrb_i  ('0),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (1'b1),
      .s_axil_bresp_o  (bresp),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_araddr_i (araddr),
      .s_axil_arprot_i ('0),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (1'b1),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .irq_o           (irq)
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

  // control outputs, in port order
  wire [7:0] controls = {key_ready, res_valid, awready, wready, bvalid, arready, rvalid, irq};

  task automatic check_controls();
    check(^controls !== 1'bx, $sformatf("control outputs unknown: %b", controls));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int cycles;

    rst_n = 1'b0;
    key_valid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    araddr = '0;

    // reset from unknown state
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_controls();
    end
    rst_n = 1'b1;

    // idle after reset
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      check_controls();
    end

    // identification register, inputs driven at the falling edge and
    // sampled 1 ns later
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = REG_ID;
    #1;
    cycles = 0;
    while (arready !== 1'b1 && cycles < WATCHDOG) begin
      @(negedge clk);
      #1;
      cycles++;
    end
    check(arready === 1'b1, "read address not accepted");
    @(negedge clk);
    arvalid = 1'b0;
    #1;
    cycles = 0;
    while (rvalid !== 1'b1 && cycles < WATCHDOG) begin
      check_controls();
      @(negedge clk);
      #1;
      cycles++;
    end
    check(rvalid === 1'b1, "no read response");
    check(rdata === ID_VALUE, $sformatf("ID read %h, expected %h", rdata, ID_VALUE));
    check(rresp === 2'b00, $sformatf("ID read response %b", rresp));

    repeat (8) begin
      @(negedge clk);
      check_controls();
    end

    if (errors == 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

endmodule
