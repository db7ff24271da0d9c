// =============================================================================
// tb_gls_fce_lookup.sv : gate-level reset test of inv_fce_lookup
// =============================================================================

`timescale 1ns / 1ps

module tb_gls_fce_lookup;
  import inv_pkg::*;
  import inv_reg_pkg::*;

  logic                 clk;
  logic                 rst_n;

  logic                 key_ready;
  logic                 res_valid;
  logic                 res_hit;
  logic [RULE_ID_W-1:0] res_rule_id;
  logic [   PRIO_W-1:0] res_prio;
  logic [ ACTION_W-1:0] res_action;
  logic [   META_W-1:0] res_meta;

  logic                 awready;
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
      .key_valid_i     (1'b0),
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
      .s_axil_awvalid_i(1'b0),
      .s_axil_awready_o(awready),
      .s_axil_awaddr_i ('0),
      .s_axil_awprot_i ('0),
      .s_axil_wvalid_i (1'b0),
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

  // control outputs, in port order
  wire [7:0] controls = {key_ready, res_valid, awready, wready, bvalid, arready, rvalid, irq};

  inv_gls_reset_check #(
      .CONTROLS(8)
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
