// =============================================================================
// inv_fce_nic.sv : nic variant top level
// =============================================================================

`include "inv_assert.svh"

module inv_fce_nic
  import inv_pkg::*;
#(
  parameter int unsigned NUM_BANKS       = NUM_BANKS_DEF,
  parameter int unsigned BANK_ENTRIES    = BANK_ENTRIES_DEF,
  parameter int unsigned TCAM_ENTRIES    = TCAM_ENTRIES_DEF,
  parameter int unsigned TCAM_SLICE_BITS = TCAM_SLICE_BITS_DEF
) (
  input  logic                clk_i,
  input  logic                rst_ni,

  // receive port 0
  input  logic                s_axis_rx0_tvalid_i,
  input  logic [BEAT_W-1:0]   s_axis_rx0_tdata_i,
  input  logic [KEEP_W-1:0]   s_axis_rx0_tkeep_i,
  input  logic                s_axis_rx0_tlast_i,
  input  logic                s_axis_rx0_tuser_i,

  // receive port 1
  input  logic                s_axis_rx1_tvalid_i,
  input  logic [BEAT_W-1:0]   s_axis_rx1_tdata_i,
  input  logic [KEEP_W-1:0]   s_axis_rx1_tkeep_i,
  input  logic                s_axis_rx1_tlast_i,
  input  logic                s_axis_rx1_tuser_i,

  // transmit port 0
  output logic                m_axis_tx0_tvalid_o,
  output logic [BEAT_W-1:0]   m_axis_tx0_tdata_o,
  output logic [KEEP_W-1:0]   m_axis_tx0_tkeep_o,
  output logic                m_axis_tx0_tlast_o,
  output logic [QUEUE_W-1:0]  m_axis_tx0_tdest_o,
  output logic [TUSER_W-1:0]  m_axis_tx0_tuser_o,
  input  logic                m_axis_tx0_tready_i,

  // transmit port 1
  output logic                m_axis_tx1_tvalid_o,
  output logic [BEAT_W-1:0]   m_axis_tx1_tdata_o,
  output logic [KEEP_W-1:0]   m_axis_tx1_tkeep_o,
  output logic                m_axis_tx1_tlast_o,
  output logic [QUEUE_W-1:0]  m_axis_tx1_tdest_o,
  output logic [TUSER_W-1:0]  m_axis_tx1_tuser_o,
  input  logic                m_axis_tx1_tready_i,

  // exception records
  output logic                m_axis_exc_tvalid_o,
  output logic [BEAT_W-1:0]   m_axis_exc_tdata_o,
  output logic [KEEP_W-1:0]   m_axis_exc_tkeep_o,
  output logic                m_axis_exc_tlast_o,
  input  logic                m_axis_exc_tready_i,

  // control
  input  logic                s_axil_awvalid_i,
  output logic                s_axil_awready_o,
  input  logic [11:0]         s_axil_awaddr_i,
  input  logic [2:0]          s_axil_awprot_i,
  input  logic                s_axil_wvalid_i,
  output logic                s_axil_wready_o,
  input  logic [31:0]         s_axil_wdata_i,
  input  logic [3:0]          s_axil_wstrb_i,
  output logic                s_axil_bvalid_o,
  input  logic                s_axil_bready_i,
  output logic [1:0]          s_axil_bresp_o,
  input  logic                s_axil_arvalid_i,
  output logic                s_axil_arready_o,
  input  logic [11:0]         s_axil_araddr_i,
  input  logic [2:0]          s_axil_arprot_i,
  output logic                s_axil_rvalid_o,
  input  logic                s_axil_rready_i,
  output logic [31:0]         s_axil_rdata_o,
  output logic [1:0]          s_axil_rresp_o,

  output logic                irq_o
);

  localparam int unsigned RULE_IDS = NUM_BANKS * BANK_ENTRIES + TCAM_ENTRIES;

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic rst_n;

  inv_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // ===========================================================================
  // Port bundles
  // ===========================================================================
  logic [NUM_PORTS-1:0]              rx_tvalid;
  logic [NUM_PORTS-1:0][BEAT_W-1:0]  rx_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0]  rx_tkeep;
  logic [NUM_PORTS-1:0]              rx_tlast;
  logic [NUM_PORTS-1:0]              rx_tuser;

  logic [NUM_PORTS-1:0]              tx_tvalid;
  logic [NUM_PORTS-1:0][BEAT_W-1:0]  tx_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0]  tx_tkeep;
  logic [NUM_PORTS-1:0]              tx_tlast;
  logic [NUM_PORTS-1:0][QUEUE_W-1:0] tx_tdest;
  logic [NUM_PORTS-1:0][TUSER_W-1:0] tx_tuser;
  logic [NUM_PORTS-1:0]              tx_tready;

  assign rx_tvalid = {s_axis_rx1_tvalid_i, s_axis_rx0_tvalid_i};
  assign rx_tdata  = {s_axis_rx1_tdata_i, s_axis_rx0_tdata_i};
  assign rx_tkeep  = {s_axis_rx1_tkeep_i, s_axis_rx0_tkeep_i};
  assign rx_tlast  = {s_axis_rx1_tlast_i, s_axis_rx0_tlast_i};
  assign rx_tuser  = {s_axis_rx1_tuser_i, s_axis_rx0_tuser_i};

  assign m_axis_tx0_tvalid_o = tx_tvalid[0];
  assign m_axis_tx0_tdata_o  = tx_tdata[0];
  assign m_axis_tx0_tkeep_o  = tx_tkeep[0];
  assign m_axis_tx0_tlast_o  = tx_tlast[0];
  assign m_axis_tx0_tdest_o  = tx_tdest[0];
  assign m_axis_tx0_tuser_o  = tx_tuser[0];
  assign m_axis_tx1_tvalid_o = tx_tvalid[1];
  assign m_axis_tx1_tdata_o  = tx_tdata[1];
  assign m_axis_tx1_tkeep_o  = tx_tkeep[1];
  assign m_axis_tx1_tlast_o  = tx_tlast[1];
  assign m_axis_tx1_tdest_o  = tx_tdest[1];
  assign m_axis_tx1_tuser_o  = tx_tuser[1];
  assign tx_tready = {m_axis_tx1_tready_i, m_axis_tx0_tready_i};

  // ===========================================================================
  // Control
  // ===========================================================================
  inv_cfg_t                      cfg;
  logic                          lookup_ready;
  logic                          age_ready;
  logic                          tables_ready;

  logic                          lk_cmd_valid;
  inv_cmd_t                      lk_cmd;
  logic                          lk_cmd_ready;
  logic                          lk_cpl_valid;
  inv_cpl_t                      lk_cpl;
  logic                          lk_rule_op_valid;
  inv_rule_op_t                  lk_rule_op;
  logic                          lk_rule_op_done;

  logic                          st_host_valid;
  inv_hop_t                      st_host;
  logic                          st_host_ready;
  logic                          st_host_rsp_valid;
  logic [CNT_W-1:0]              st_host_packets;
  logic [CNT_W-1:0]              st_host_bytes;

  logic                          age_op_valid;
  inv_rule_op_t                  age_op;
  logic                          age_op_ready;
  logic                          age_op_done;
  logic                          age_evt_valid;
  inv_evt_t                      age_evt;
  logic                          age_evt_ready;

  inv_port_cnt_t [NUM_PORTS-1:0] port_cnt;

  logic                          graph_wr_valid;
  logic [11:0]                   graph_wr_addr;
  logic [31:0]                   graph_wr_data;
  logic                          graph_wr_error;
  logic [11:0]                   graph_rd_addr;
  logic [31:0]                   graph_rd_data;
  logic                          graph_rd_error;
  logic                          graph_done;

  inv_ctrl #(
    .NUM_BANKS       (NUM_BANKS),
    .BANK_ENTRIES    (BANK_ENTRIES),
    .TCAM_ENTRIES    (TCAM_ENTRIES),
    .TCAM_SLICE_BITS (TCAM_SLICE_BITS),
    .LOOKUP_VARIANT  (1'b0)
  ) u_ctrl (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .s_axil_awvalid_i    (s_axil_awvalid_i),
    .s_axil_awready_o    (s_axil_awready_o),
    .s_axil_awaddr_i     (s_axil_awaddr_i),
    .s_axil_awprot_i     (s_axil_awprot_i),
    .s_axil_wvalid_i     (s_axil_wvalid_i),
    .s_axil_wready_o     (s_axil_wready_o),
    .s_axil_wdata_i      (s_axil_wdata_i),
    .s_axil_wstrb_i      (s_axil_wstrb_i),
    .s_axil_bvalid_o     (s_axil_bvalid_o),
    .s_axil_bready_i     (s_axil_bready_i),
    .s_axil_bresp_o      (s_axil_bresp_o),
    .s_axil_arvalid_i    (s_axil_arvalid_i),
    .s_axil_arready_o    (s_axil_arready_o),
    .s_axil_araddr_i     (s_axil_araddr_i),
    .s_axil_arprot_i     (s_axil_arprot_i),
    .s_axil_rvalid_o     (s_axil_rvalid_o),
    .s_axil_rready_i     (s_axil_rready_i),
    .s_axil_rdata_o      (s_axil_rdata_o),
    .s_axil_rresp_o      (s_axil_rresp_o),
    .irq_o               (irq_o),
    .cfg_o               (cfg),
    .tables_ready_i      (tables_ready),
    .lk_cmd_valid_o      (lk_cmd_valid),
    .lk_cmd_o            (lk_cmd),
    .lk_cmd_ready_i      (lk_cmd_ready),
    .lk_cpl_valid_i      (lk_cpl_valid),
    .lk_cpl_i            (lk_cpl),
    .lk_rule_op_valid_i  (lk_rule_op_valid),
    .lk_rule_op_i        (lk_rule_op),
    .lk_rule_op_done_o   (lk_rule_op_done),
    .st_host_valid_o     (st_host_valid),
    .st_host_o           (st_host),
    .st_host_ready_i     (st_host_ready),
    .st_host_rsp_valid_i (st_host_rsp_valid),
    .st_host_packets_i   (st_host_packets),
    .st_host_bytes_i     (st_host_bytes),
    .age_op_valid_o      (age_op_valid),
    .age_op_o            (age_op),
    .age_op_ready_i      (age_op_ready),
    .age_op_done_i       (age_op_done),
    .age_evt_valid_i     (age_evt_valid),
    .age_evt_i           (age_evt),
    .age_evt_ready_o     (age_evt_ready),
    .cnt_i               (port_cnt),
    .graph_wr_valid_o    (graph_wr_valid),
    .graph_wr_addr_o     (graph_wr_addr),
    .graph_wr_data_o     (graph_wr_data),
    .graph_wr_error_i    (graph_wr_error),
    .graph_rd_addr_o     (graph_rd_addr),
    .graph_rd_data_i     (graph_rd_data),
    .graph_rd_error_i    (graph_rd_error),
    .graph_irq_i         (graph_done)
  );

  // ===========================================================================
  // Parse graph, shared by both ports
  // ===========================================================================
  logic [NUM_PORTS-1:0][inv_parse_pkg::GRAPH_COPIES-1:0] graph_busy;
  logic                                                  graph_copy;
  inv_parse_pkg::inv_parse_graph_t [inv_parse_pkg::GRAPH_COPIES-1:0] graph;

  inv_parse_graph u_parse_graph (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .reg_wr_valid_i (graph_wr_valid),
    .reg_wr_addr_i  (graph_wr_addr),
    .reg_wr_data_i  (graph_wr_data),
    .reg_wr_error_o (graph_wr_error),
    .reg_rd_addr_i  (graph_rd_addr),
    .reg_rd_data_o  (graph_rd_data),
    .reg_rd_error_o (graph_rd_error),
    .done_o         (graph_done),
    .busy_i         (graph_busy),
    .copy_o         (graph_copy),
    .graph_o        (graph)
  );

  // ===========================================================================
  // Ingress and key arbitration
  // ===========================================================================
  logic          [NUM_PORTS-1:0] beat_valid;
  inv_beat_t     [NUM_PORTS-1:0] beat;
  logic          [NUM_PORTS-1:0] port_key_valid;
  inv_key_req_t  [NUM_PORTS-1:0] port_key;
  inv_port_cnt_t [NUM_PORTS-1:0] ingress_cnt;

  logic                          key_valid;
  inv_key_req_t                  key;
  logic          [NUM_PORTS-1:0] shed;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_ingress
    inv_ingress #(
      .PORT (SRC_W'(port))
    ) u_ingress (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .enable_i        (tables_ready),
      .s_axis_tvalid_i (rx_tvalid[port]),
      .s_axis_tdata_i  (rx_tdata[port]),
      .s_axis_tkeep_i  (rx_tkeep[port]),
      .s_axis_tlast_i  (rx_tlast[port]),
      .s_axis_tuser_i  (rx_tuser[port]),
      .beat_valid_o    (beat_valid[port]),
      .beat_o          (beat[port]),
      .key_valid_o     (port_key_valid[port]),
      .key_o           (port_key[port]),
      .cnt_o           (ingress_cnt[port]),
      .graph_i         (graph),
      .graph_copy_i    (graph_copy),
      .graph_busy_o    (graph_busy[port])
    );
  end

  inv_key_arb u_key_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .key_valid_i (port_key_valid),
    .key_i       (port_key),
    .shed_i      (shed),
    .key_valid_o (key_valid),
    .key_o       (key)
  );

  // ===========================================================================
  // Lookup
  // ===========================================================================
  logic                 result_valid;
  inv_result_t          result;
  logic [NUM_PORTS-1:0] retire;
  logic [NUM_PORTS-1:0] res_valid;

  inv_lookup #(
    .NUM_BANKS       (NUM_BANKS),
    .BANK_ENTRIES    (BANK_ENTRIES),
    .TCAM_ENTRIES    (TCAM_ENTRIES),
    .TCAM_SLICE_BITS (TCAM_SLICE_BITS),
    .NUM_SRCS        (NUM_PORTS)
  ) u_lookup (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .ready_o         (lookup_ready),
    .key_valid_i     (key_valid),
    .key_i           (key),
    .result_valid_o  (result_valid),
    .result_o        (result),
    .cmd_valid_i     (lk_cmd_valid),
    .cmd_i           (lk_cmd),
    .cmd_ready_o     (lk_cmd_ready),
    .cpl_valid_o     (lk_cpl_valid),
    .cpl_o           (lk_cpl),
    .rule_op_valid_o (lk_rule_op_valid),
    .rule_op_o       (lk_rule_op),
    .rule_op_done_i  (lk_rule_op_done),
    .retire_i        (retire)
  );

  inv_nic_route u_route (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .lookup_ready_i (lookup_ready),
    .age_ready_i    (age_ready),
    .tables_ready_o (tables_ready),
    .result_valid_i (result_valid),
    .result_src_i   (result.src),
    .res_valid_o    (res_valid)
  );

  // ===========================================================================
  // Edit, exceptions and statistics
  // ===========================================================================
  logic          [NUM_PORTS-1:0]             exc_hdr_valid;
  inv_exc_hdr_t  [NUM_PORTS-1:0]             exc_hdr;
  logic          [NUM_PORTS-1:0]             exc_beat_valid;
  logic          [NUM_PORTS-1:0][BEAT_W-1:0] exc_beat_data;
  logic          [NUM_PORTS-1:0][KEEP_W-1:0] exc_beat_keep;
  logic          [NUM_PORTS-1:0]             exc_beat_last;
  logic          [NUM_PORTS-1:0]             exc_sent;
  logic          [NUM_PORTS-1:0]             exc_refused;

  logic          [NUM_PORTS-1:0]             fop_valid;
  inv_fop_t      [NUM_PORTS-1:0]             fop;
  logic          [NUM_PORTS-1:0]             fop_full;
  inv_port_cnt_t [NUM_PORTS-1:0]             edit_cnt;

  logic                                      scan_valid;
  logic          [RULE_ID_W-1:0]             scan_rule;
  logic                                      scan_ready;
  logic                                      scan_rsp_valid;
  logic                                      scan_hit;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_edit
    inv_edit #(
      .PORT (SRC_W'(port))
    ) u_edit (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .beat_valid_i     (beat_valid[port]),
      .beat_i           (beat[port]),
      .res_valid_i      (res_valid[port]),
      .res_i            (result),
      .m_axis_tvalid_o  (tx_tvalid[port]),
      .m_axis_tdata_o   (tx_tdata[port]),
      .m_axis_tkeep_o   (tx_tkeep[port]),
      .m_axis_tlast_o   (tx_tlast[port]),
      .m_axis_tdest_o   (tx_tdest[port]),
      .m_axis_tuser_o   (tx_tuser[port]),
      .m_axis_tready_i  (tx_tready[port]),
      .exc_hdr_valid_o  (exc_hdr_valid[port]),
      .exc_hdr_o        (exc_hdr[port]),
      .exc_beat_valid_o (exc_beat_valid[port]),
      .exc_beat_data_o  (exc_beat_data[port]),
      .exc_beat_keep_o  (exc_beat_keep[port]),
      .exc_beat_last_o  (exc_beat_last[port]),
      .fop_valid_o      (fop_valid[port]),
      .fop_o            (fop[port]),
      .fop_full_i       (fop_full[port]),
      .shed_o           (shed[port]),
      .cnt_o            (edit_cnt[port])
    );
  end

  inv_excp u_excp (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .hdr_valid_i     (exc_hdr_valid),
    .hdr_i           (exc_hdr),
    .beat_valid_i    (exc_beat_valid),
    .beat_data_i     (exc_beat_data),
    .beat_keep_i     (exc_beat_keep),
    .beat_last_i     (exc_beat_last),
    .m_axis_tvalid_o (m_axis_exc_tvalid_o),
    .m_axis_tdata_o  (m_axis_exc_tdata_o),
    .m_axis_tkeep_o  (m_axis_exc_tkeep_o),
    .m_axis_tlast_o  (m_axis_exc_tlast_o),
    .m_axis_tready_i (m_axis_exc_tready_i),
    .sent_o          (exc_sent),
    .refused_o       (exc_refused)
  );

  inv_stats #(
    .RULE_IDS (RULE_IDS),
    .NUM_SRCS (NUM_PORTS)
  ) u_stats (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .fop_valid_i      (fop_valid),
    .fop_i            (fop),
    .fop_full_o       (fop_full),
    .retire_o         (retire),
    .host_valid_i     (st_host_valid),
    .host_i           (st_host),
    .host_ready_o     (st_host_ready),
    .host_rsp_valid_o (st_host_rsp_valid),
    .host_packets_o   (st_host_packets),
    .host_bytes_o     (st_host_bytes),
    .scan_valid_i     (scan_valid),
    .scan_rule_i      (scan_rule),
    .scan_ready_o     (scan_ready),
    .scan_rsp_valid_o (scan_rsp_valid),
    .scan_hit_o       (scan_hit)
  );

  inv_age #(
    .RULE_IDS (RULE_IDS)
  ) u_age (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .ready_o          (age_ready),
    .tick_i           (cfg.age_tick),
    .op_valid_i       (age_op_valid),
    .op_i             (age_op),
    .op_ready_o       (age_op_ready),
    .op_done_o        (age_op_done),
    .scan_valid_o     (scan_valid),
    .scan_rule_o      (scan_rule),
    .scan_ready_i     (scan_ready),
    .scan_rsp_valid_i (scan_rsp_valid),
    .scan_hit_i       (scan_hit),
    .evt_valid_o      (age_evt_valid),
    .evt_o            (age_evt),
    .evt_ready_i      (age_evt_ready)
  );

  // ===========================================================================
  // Per-port counters
  // ===========================================================================
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_cnt
    always_comb begin
      port_cnt[port]                  = '0;
      port_cnt[port].frame_in         = ingress_cnt[port].frame_in;
      port_cnt[port].bytes_in         = ingress_cnt[port].bytes_in;
      port_cnt[port].drop_runt        = ingress_cnt[port].drop_runt;
      port_cnt[port].drop_mac_err     = ingress_cnt[port].drop_mac_err;
      port_cnt[port].drop_oversize    = ingress_cnt[port].drop_oversize;
      port_cnt[port].drop_not_ready   = ingress_cnt[port].drop_not_ready;
      port_cnt[port].hit              = edit_cnt[port].hit;
      port_cnt[port].miss             = edit_cnt[port].miss;
      port_cnt[port].drop_late        = edit_cnt[port].drop_late;
      port_cnt[port].drop_output_full = edit_cnt[port].drop_output_full;
      port_cnt[port].drop_action      = edit_cnt[port].drop_action;
      port_cnt[port].drop_ttl         = edit_cnt[port].drop_ttl;
      port_cnt[port].drop_miss        = edit_cnt[port].drop_miss;
      port_cnt[port].exc_sent         = exc_sent[port];
      port_cnt[port].exc_refused      = exc_refused[port];
      port_cnt[port].edit_host        = edit_cnt[port].edit_host;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_INIT(banks_in_range, (NUM_BANKS >= 2) && (NUM_BANKS <= MAX_BANKS))
  `INV_ASSERT_INIT(bank_entries_in_range,
                   (BANK_ENTRIES >= 1024) && (BANK_ENTRIES <= MAX_BANK_ENTRIES)
                   && ((BANK_ENTRIES & (BANK_ENTRIES - 1)) == 0))
  `INV_ASSERT_INIT(tcam_entries_in_range,
                   (TCAM_ENTRIES >= 64) && (TCAM_ENTRIES <= MAX_TCAM_ENTRIES)
                   && ((TCAM_ENTRIES & (TCAM_ENTRIES - 1)) == 0))
  `INV_ASSERT_INIT(slice_bits_valid, (TCAM_SLICE_BITS == 8) || (TCAM_SLICE_BITS == 4))

  `INV_ASSERT_NEVER(no_frame_before_ready, |beat_valid && !tables_ready, clk_i, rst_n)
  `INV_ASSERT_KNOWN(tx0_valid_known, m_axis_tx0_tvalid_o, clk_i, rst_n)
  `INV_ASSERT_KNOWN(tx1_valid_known, m_axis_tx1_tvalid_o, clk_i, rst_n)
  `INV_ASSERT_KNOWN(exc_valid_known, m_axis_exc_tvalid_o, clk_i, rst_n)
  `INV_ASSERT_KNOWN(irq_known, irq_o, clk_i, rst_n)

endmodule
