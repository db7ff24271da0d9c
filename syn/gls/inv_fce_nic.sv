// =============================================================================
// inv_fce_nic.sv : shell over the synthesized inv_fce_nic netlist
// =============================================================================

// The testbench instantiates the RTL top by name with its parameters. This
// shell takes its place in the gate-level build and refuses any point other
// than the one the netlist was synthesized at.
module inv_fce_nic
  import inv_pkg::*;
#(
    parameter int unsigned NUM_BANKS       = NUM_BANKS_DEF,
    parameter int unsigned BANK_ENTRIES    = BANK_ENTRIES_DEF,
    parameter int unsigned TCAM_ENTRIES    = TCAM_ENTRIES_DEF,
    parameter int unsigned TCAM_SLICE_BITS = TCAM_SLICE_BITS_DEF
) (
    input logic clk_i,
    input logic rst_ni,

    // receive port 0
    input logic              s_axis_rx0_tvalid_i,
    input logic [BEAT_W-1:0] s_axis_rx0_tdata_i,
    input logic [KEEP_W-1:0] s_axis_rx0_tkeep_i,
    input logic              s_axis_rx0_tlast_i,
    input logic              s_axis_rx0_tuser_i,

    // receive port 1
    input logic              s_axis_rx1_tvalid_i,
    input logic [BEAT_W-1:0] s_axis_rx1_tdata_i,
    input logic [KEEP_W-1:0] s_axis_rx1_tkeep_i,
    input logic              s_axis_rx1_tlast_i,
    input logic              s_axis_rx1_tuser_i,

    // transmit port 0
    output logic               m_axis_tx0_tvalid_o,
    output logic [ BEAT_W-1:0] m_axis_tx0_tdata_o,
    output logic [ KEEP_W-1:0] m_axis_tx0_tkeep_o,
    output logic               m_axis_tx0_tlast_o,
    output logic [QUEUE_W-1:0] m_axis_tx0_tdest_o,
    output logic [TUSER_W-1:0] m_axis_tx0_tuser_o,
    input  logic               m_axis_tx0_tready_i,

    // transmit port 1
    output logic               m_axis_tx1_tvalid_o,
    output logic [ BEAT_W-1:0] m_axis_tx1_tdata_o,
    output logic [ KEEP_W-1:0] m_axis_tx1_tkeep_o,
    output logic               m_axis_tx1_tlast_o,
    output logic [QUEUE_W-1:0] m_axis_tx1_tdest_o,
    output logic [TUSER_W-1:0] m_axis_tx1_tuser_o,
    input  logic               m_axis_tx1_tready_i,

    // exception records
    output logic              m_axis_exc_tvalid_o,
    output logic [BEAT_W-1:0] m_axis_exc_tdata_o,
    output logic [KEEP_W-1:0] m_axis_exc_tkeep_o,
    output logic              m_axis_exc_tlast_o,
    input  logic              m_axis_exc_tready_i,

    // control
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [11:0] s_axil_awaddr_i,
    input  logic [ 2:0] s_axil_awprot_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    output logic [ 1:0] s_axil_bresp_o,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    input  logic [11:0] s_axil_araddr_i,
    input  logic [ 2:0] s_axil_arprot_i,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,

    output logic irq_o
);

  if (NUM_BANKS != 2 || BANK_ENTRIES != 1024 || TCAM_ENTRIES != 64 || TCAM_SLICE_BITS != 8)
  begin : g_point_check
    $error("inv_fce_nic netlist: synthesized at the minimum point only");
  end

  inv_fce_nic_gate u_gate (.*);

endmodule
