// =============================================================================
// tb_gls_fce_nic.sv : gate-level reset test of inv_fce_nic
// =============================================================================

`timescale 1ns / 1ps

module tb_gls_fce_nic;
  import inv_pkg::*;
  import inv_reg_pkg::*;

  logic               clk;
  logic               rst_n;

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

  logic               awready;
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
      .s_axis_rx0_tvalid_i(1'b0),
      .s_axis_rx0_tdata_i ('0),
      .s_axis_rx0_tkeep_i ('0),
      .s_axis_rx0_tlast_i (1'b0),
      .s_axis_rx0_tuser_i (1'b0),
      .s_axis_rx1_tvalid_i(1'b0),
      .s_axis_rx1_tdata_i ('0),
      .s_axis_rx1_tkeep_i ('0),
      .s_axis_rx1_tlast_i (1'b0),
      .s_axis_rx1_tuser_i (1'b0),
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
      .s_axil_awvalid_i   (1'b0),
      .s_axil_awready_o   (awready),
      .s_axil_awaddr_i    ('0),
      .s_axil_awprot_i    ('0),
      .s_axil_wvalid_i    (1'b0),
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

  // control outputs, in port order
  wire [8:0] controls = {
    tx0_tvalid, tx1_tvalid, exc_tvalid, awready, wready, bvalid, arready, rvalid, irq
  };

  inv_gls_reset_check #(
      .CONTROLS(9)
  ) u_check (
      .clk_o     (clk),
      .rst_no    (rst_n),
      .controls_i(controls),
      .arvalid_o (arvalid),
      .arready_i (arready),
      .araddr_o  (araddr),
      .rvalid_i  (rvalid),
      .rdata_i   (rdata),
      .rresp_i   (rresp)
  );

endmodule
