// =============================================================================
// tb_gls_fce_nic.sv : gate-level reset test of inv_fce_nic
// =============================================================================

`timescale 1ns / 1ps

module tb_gls_fce_nic;
  import inv_pkg::*;
  import inv_reg_pkg::*;

  localparam int PERIOD = 10;
  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 200;
  localparam int WATCHDOG = 100;

  logic               clk;
  logic               rst_n;

  logic [        1:0] rx_tvalid;
  logic [ BEAT_W-1:0] rx_tdata;
  logic [ KEEP_W-1:0] rx_tkeep;
  logic               rx_tlast;
  logic               rx_tuser;

  logic               tx0_tvalid;
  logic [ BEAT_W-1:0] tx0_tdata;
  logic [ KEEP_W-1:0] tx0_tkeep;
  logic               tx0_tlast;
  logic [QUEUE_W-1:0] tx0_tdest;
  logic [TUSER_W-1:0] tx0_tuser;
  logic               tx1_tvalid;
  logic [ BEAT_W-1:0] tx1_tdata;
  logic [ KEEP_W-1:0] tx1_tkeep;
  logic               tx1_tlast;
  logic [QUEUE_W-1:0] tx1_tdest;
  logic [TUSER_W-1:0] tx1_tuser;
  logic               exc_tvalid;
  logic [ BEAT_W-1:0] exc_tdata;
  logic [ KEEP_W-1:0] exc_tkeep;
  logic               exc_tlast;

  logic               awvalid;
  logic               awready;
  logic               wvalid;
  logic               wready;
  logic               bvalid;
  logic [        1:0] bresp;
  logic               arvalid;
  logic               arready;
  logic [ ADDR_W-1:0] araddr;
  logic               rvalid;
  logic [       31:0] rdata;
  logic [        1:0] rresp;
  logic               irq;

  inv_fce_nic u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .s_axis_rx0_tvalid_i(rx_tvalid[0]),
      .s_axis_rx0_tdata_i (rx_tdata),
      .s_axis_rx0_tkeep_i (rx_tkeep),
      .s_axis_rx0_tlast_i (rx_tlast),
      .s_axis_rx0_tuser_i (rx_tuser),
      .s_axis_rx1_tvalid_i(rx_tvalid[1]),
      .s_axis_rx1_tdata_i (rx_tdata),
      .s_axis_rx1_tkeep_i (rx_tkeep),
      .s_axis_rx1_tlast_i (rx_tlast),
      .s_axis_rx1_tuser_i (rx_tuser),
      .m_axis_tx0_tvalid_o(tx0_tvalid),
      .m_axis_tx0_tdata_o (tx0_tdata),
      .m_axis_tx0_tkeep_o (tx0_tkeep),
      .m_axis_tx0_tlast_o (tx0_tlast),
      .m_axis_tx0_tdest_o (tx0_tdest),
      .m_axis_tx0_tuser_o (tx0_tuser),
      .m_axis_tx0_tready_i(1'b1),
      .m_axis_tx1_tvalid_o(tx1_tvalid),
      .m_axis_tx1_tdata_o (tx1_tdata),
      .m_axis_tx1_tkeep_o (tx1_tkeep),
      .m_axis_tx1_tlast_o (tx1_tlast),
      .m_axis_tx1_tdest_o (tx1_tdest),
      .m_axis_tx1_tuser_o (tx1_tuser),
      .m_axis_tx1_tready_i(1'b1),
      .m_axis_exc_tvalid_o(exc_tvalid),
      .m_axis_exc_tdata_o (exc_tdata),
      .m_axis_exc_tkeep_o (exc_tkeep),
      .m_axis_exc_tlast_o (exc_tlast),
      .m_axis_exc_tready_i(1'b1),
      .s_axil_awvalid_i   (awvalid),
      .s_axil_awready_o   (awready),
      .s_axil_awaddr_i    ('0),
      .s_axil_awprot_i    ('0),
      .s_axil_wvalid_i    (wvalid),
      .s_axil_wready_o    (wready),
      .s_axil_wdata_i     ('0),
      .s_axil_wstrb_i     ('0),
      .s_axil_bvalid_o    (bvalid),
      .s_axil_bready_i    (1'b1),
      .s_axil_bresp_o     (bresp),
      .s_axil_arvalid_i   (arvalid),
      .s_axil_arready_o   (arready),
      .s_axil_araddr_i    (araddr),
      .s_axil_arprot_i    ('0),
      .s_axil_rvalid_o    (rvalid),
      .s_axil_rready_i    (1'b1),
      .s_axil_rdata_o     (rdata),
      .s_axil_rresp_o     (rresp),
      .irq_o              (irq)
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
  wire [8:0] controls = {
    tx0_tvalid, tx1_tvalid, exc_tvalid, awready, wready, bvalid, arready, rvalid, irq
  };

  task automatic check_controls();
    check(^controls !== 1'bx, $sformatf("control outputs unknown: %b", controls));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int cycles;

    rst_n = 1'b0;
    rx_tvalid = '0;
    rx_tdata = '0;
    rx_tkeep = '0;
    rx_tlast = 1'b0;
    rx_tuser = 1'b0;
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
