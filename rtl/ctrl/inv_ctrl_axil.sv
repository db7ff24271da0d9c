// =============================================================================
// inv_ctrl_axil.sv : AXI4-Lite slave to register access
// =============================================================================

`include "inv_assert.svh"

// One write and one read are held at a time. AW and W are taken together or
// in either order; the write is carried out once both are held and the last
// response has been taken. Every ready is low in reset and in the first
// cycle after it.
module inv_ctrl_axil #(
    localparam int unsigned ADDR_W = inv_reg_pkg::ADDR_W
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // AXI4-Lite slave
    input  logic              s_axil_awvalid_i,
    output logic              s_axil_awready_o,
    input  logic [ADDR_W-1:0] s_axil_awaddr_i,
    input  logic              s_axil_wvalid_i,
    output logic              s_axil_wready_o,
    input  logic [      31:0] s_axil_wdata_i,
    output logic              s_axil_bvalid_o,
    input  logic              s_axil_bready_i,
    output logic [       1:0] s_axil_bresp_o,
    input  logic              s_axil_arvalid_i,
    output logic              s_axil_arready_o,
    input  logic [ADDR_W-1:0] s_axil_araddr_i,
    output logic              s_axil_rvalid_o,
    input  logic              s_axil_rready_i,
    output logic [      31:0] s_axil_rdata_o,
    output logic [       1:0] s_axil_rresp_o,
    // register access
    output logic              wr_valid_o,
    output logic [ADDR_W-1:0] wr_addr_o,
    output logic [      31:0] wr_data_o,
    input  logic              wr_error_i,
    output logic [ADDR_W-1:0] rd_addr_o,
    input  logic [      31:0] rd_data_i,
    input  logic              rd_error_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic              alive_q;
  logic              aw_held_q;
  logic [ADDR_W-1:0] aw_addr_q;
  logic              w_held_q;
  logic [      31:0] w_data_q;
  logic              b_valid_q;
  logic [       1:0] b_resp_q;
  logic              ar_held_q;
  logic [ADDR_W-1:0] ar_addr_q;
  logic              r_valid_q;
  logic [      31:0] r_data_q;
  logic [       1:0] r_resp_q;
  logic              aw_take;
  logic              w_take;
  logic              ar_take;
  logic              write_go;
  logic              read_go;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  assign s_axil_awready_o = alive_q && !aw_held_q && !b_valid_q;
  assign s_axil_wready_o = alive_q && !w_held_q && !b_valid_q;
  assign s_axil_arready_o = alive_q && !ar_held_q && !r_valid_q;

  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;
  assign write_go = aw_held_q && w_held_q && !b_valid_q;
  assign read_go = ar_held_q && !r_valid_q;

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q   <= 1'b0;
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
      ar_held_q <= 1'b0;
      ar_addr_q <= '0;
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= RESP_OKAY;
    end else begin
      alive_q <= 1'b1;

      // write
      if (aw_take) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr_i;
      end
      if (w_take) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
      end
      if (write_go) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        b_valid_q <= 1'b1;
        b_resp_q  <= wr_error_i ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end

      // read
      if (ar_take) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= s_axil_araddr_i;
      end
      if (read_go) begin
        ar_held_q <= 1'b0;
        r_valid_q <= 1'b1;
        r_data_q  <= rd_error_i ? '0 : rd_data_i;
        r_resp_q  <= rd_error_i ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_rready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = b_resp_q;
  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o = r_data_q;
  assign s_axil_rresp_o = r_resp_q;

  assign wr_valid_o = write_go;
  assign wr_addr_o = aw_addr_q;
  assign wr_data_o = w_data_q;
  assign rd_addr_o = ar_addr_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `INV_ASSERT(axil_b_stable, (s_axil_bvalid_o && !s_axil_bready_i) |=> (s_axil_bvalid_o && $stable
                             (s_axil_bresp_o)))
  `INV_ASSERT(axil_r_stable, (s_axil_rvalid_o && !s_axil_rready_i) |=> (s_axil_rvalid_o && $stable
                             (s_axil_rdata_o) && $stable(s_axil_rresp_o)))
  `INV_ASSERT_NEVER(axil_write_without_both, wr_valid_o && !(aw_held_q && w_held_q))

endmodule
