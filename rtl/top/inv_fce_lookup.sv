// =============================================================================
// inv_fce_lookup.sv : lookup variant top level
// =============================================================================

`include "inv_assert.svh"

module inv_fce_lookup
  import inv_pkg::*;
#(
    parameter int unsigned NUM_BANKS       = NUM_BANKS_DEF,
    parameter int unsigned BANK_ENTRIES    = BANK_ENTRIES_DEF,
    parameter int unsigned TCAM_ENTRIES    = TCAM_ENTRIES_DEF,
    parameter int unsigned TCAM_SLICE_BITS = TCAM_SLICE_BITS_DEF
) (
    input logic clk_i,
    input logic rst_ni,

    // keys
    input  logic                  key_valid_i,
    output logic                  key_ready_o,
    input  inv_key_t              key_i,
    input  logic     [META_W-1:0] key_meta_i,
    input  logic     [ LEN_W-1:0] key_len_i,

    // results
    output logic                        res_valid_o,
    output logic                        res_hit_o,
    output logic        [RULE_ID_W-1:0] res_rule_id_o,
    output logic        [   PRIO_W-1:0] res_prio_o,
    output inv_action_t                 res_action_o,
    output logic        [   META_W-1:0] res_meta_o,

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

  localparam int unsigned RULE_IDS = NUM_BANKS * BANK_ENTRIES + TCAM_ENTRIES;

  // parameter range
  localparam bit BANK_ENTRIES_OK = (BANK_ENTRIES >= 1024) && (BANK_ENTRIES <= MAX_BANK_ENTRIES)
                                  && ((BANK_ENTRIES & (BANK_ENTRIES - 1)) == 0);
  localparam bit TCAM_ENTRIES_OK = (TCAM_ENTRIES >= 64) && (TCAM_ENTRIES <= MAX_TCAM_ENTRIES)
                                  && ((TCAM_ENTRIES & (TCAM_ENTRIES - 1)) == 0);

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic rst_n;

  inv_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ===========================================================================
  // Control
  // ===========================================================================
  // The lookup variant has no miss queue or exception stream, so their
  // configuration fields are left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  inv_cfg_t                      cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // There is no parse graph, so its register window is never forwarded.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          graph_wr_valid;
  logic [11:0]                   graph_wr_addr;
  logic [31:0]                   graph_wr_data;
  logic [11:0]                   graph_rd_addr;
  /* verilator lint_on UNUSEDSIGNAL */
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
  logic          [    CNT_W-1:0] st_host_packets;
  logic          [    CNT_W-1:0] st_host_bytes;

  logic                          age_op_valid;
  inv_rule_op_t                  age_op;
  logic                          age_op_ready;
  logic                          age_op_done;
  logic                          age_evt_valid;
  inv_evt_t                      age_evt;
  logic                          age_evt_ready;

  inv_port_cnt_t [NUM_PORTS-1:0] port_cnt;

  inv_ctrl #(
      .NUM_BANKS      (NUM_BANKS),
      .BANK_ENTRIES   (BANK_ENTRIES),
      .TCAM_ENTRIES   (TCAM_ENTRIES),
      .TCAM_SLICE_BITS(TCAM_SLICE_BITS),
      .LOOKUP_VARIANT (1'b1)
  ) u_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .s_axil_awvalid_i   (s_axil_awvalid_i),
      .s_axil_awready_o   (s_axil_awready_o),
      .s_axil_awaddr_i    (s_axil_awaddr_i),
      .s_axil_awprot_i    (s_axil_awprot_i),
      .s_axil_wvalid_i    (s_axil_wvalid_i),
      .s_axil_wready_o    (s_axil_wready_o),
      .s_axil_wdata_i     (s_axil_wdata_i),
      .s_axil_wstrb_i     (s_axil_wstrb_i),
      .s_axil_bvalid_o    (s_axil_bvalid_o),
      .s_axil_bready_i    (s_axil_bready_i),
      .s_axil_bresp_o     (s_axil_bresp_o),
      .s_axil_arvalid_i   (s_axil_arvalid_i),
      .s_axil_arready_o   (s_axil_arready_o),
      .s_axil_araddr_i    (s_axil_araddr_i),
      .s_axil_arprot_i    (s_axil_arprot_i),
      .s_axil_rvalid_o    (s_axil_rvalid_o),
      .s_axil_rready_i    (s_axil_rready_i),
      .s_axil_rdata_o     (s_axil_rdata_o),
      .s_axil_rresp_o     (s_axil_rresp_o),
      .irq_o              (irq_o),
      .cfg_o              (cfg),
      .tables_ready_i     (tables_ready),
      .lk_cmd_valid_o     (lk_cmd_valid),
      .lk_cmd_o           (lk_cmd),
      .lk_cmd_ready_i     (lk_cmd_ready),
      .lk_cpl_valid_i     (lk_cpl_valid),
      .lk_cpl_i           (lk_cpl),
      .lk_rule_op_valid_i (lk_rule_op_valid),
      .lk_rule_op_i       (lk_rule_op),
      .lk_rule_op_done_o  (lk_rule_op_done),
      .st_host_valid_o    (st_host_valid),
      .st_host_o          (st_host),
      .st_host_ready_i    (st_host_ready),
      .st_host_rsp_valid_i(st_host_rsp_valid),
      .st_host_packets_i  (st_host_packets),
      .st_host_bytes_i    (st_host_bytes),
      .age_op_valid_o     (age_op_valid),
      .age_op_o           (age_op),
      .age_op_ready_i     (age_op_ready),
      .age_op_done_i      (age_op_done),
      .age_evt_valid_i    (age_evt_valid),
      .age_evt_i          (age_evt),
      .age_evt_ready_o    (age_evt_ready),
      .cnt_i              (port_cnt),
      .graph_wr_valid_o   (graph_wr_valid),
      .graph_wr_addr_o    (graph_wr_addr),
      .graph_wr_data_o    (graph_wr_data),
      .graph_wr_error_i   (1'b1),
      .graph_rd_addr_o    (graph_rd_addr),
      .graph_rd_data_i    ('0),
      .graph_rd_error_i   (1'b1),
      .graph_irq_i        (1'b0)
  );

  // ===========================================================================
  // Lookup
  // ===========================================================================
  logic               key_accept;
  inv_key_req_t       key_req;
  logic               result_valid;
  // source, sequence and key of a result are not returned by this variant
  /* verilator lint_off UNUSEDSIGNAL */
  inv_result_t        result;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [0:0] retire;

  assign key_req = '{src: '0, seq: '0, meta: key_meta_i, key: key_i};

  inv_lookup #(
      .NUM_BANKS      (NUM_BANKS),
      .BANK_ENTRIES   (BANK_ENTRIES),
      .TCAM_ENTRIES   (TCAM_ENTRIES),
      .TCAM_SLICE_BITS(TCAM_SLICE_BITS),
      .NUM_SRCS       (1)
  ) u_lookup (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .ready_o        (lookup_ready),
      .key_valid_i    (key_accept),
      .key_i          (key_req),
      .result_valid_o (result_valid),
      .result_o       (result),
      .cmd_valid_i    (lk_cmd_valid),
      .cmd_i          (lk_cmd),
      .cmd_ready_o    (lk_cmd_ready),
      .cpl_valid_o    (lk_cpl_valid),
      .cpl_o          (lk_cpl),
      .rule_op_valid_o(lk_rule_op_valid),
      .rule_op_o      (lk_rule_op),
      .rule_op_done_i (lk_rule_op_done),
      .retire_i       (retire)
  );

  // ===========================================================================
  // Key admission and result port
  // ===========================================================================
  logic                fop_valid;
  inv_fop_t            fop;
  logic          [0:0] stats_full;
  inv_port_cnt_t       cnt;

  inv_pipe_port u_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .lookup_ready_i  (lookup_ready),
      .age_ready_i     (age_ready),
      .tables_ready_o  (tables_ready),
      .reserve_i       (cfg.reserve),
      .key_valid_i     (key_valid_i),
      .key_ready_o     (key_ready_o),
      .key_len_i       (key_len_i),
      .key_accept_o    (key_accept),
      .result_valid_i  (result_valid),
      .result_hit_i    (result.hit),
      .result_rule_id_i(result.rule_id),
      .result_prio_i   (result.prio),
      .result_action_i (result.action),
      .result_meta_i   (result.meta),
      .res_valid_o     (res_valid_o),
      .res_hit_o       (res_hit_o),
      .res_rule_id_o   (res_rule_id_o),
      .res_prio_o      (res_prio_o),
      .res_action_o    (res_action_o),
      .res_meta_o      (res_meta_o),
      .fop_valid_o     (fop_valid),
      .fop_o           (fop),
      .fop_full_i      (stats_full[0]),
      .cnt_o           (cnt)
  );

  // ===========================================================================
  // Statistics
  // ===========================================================================
  logic                 scan_valid;
  logic [RULE_ID_W-1:0] scan_rule;
  logic                 scan_ready;
  logic                 scan_rsp_valid;
  logic                 scan_hit;

  inv_stats #(
      .RULE_IDS(RULE_IDS),
      .NUM_SRCS(1)
  ) u_stats (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .fop_valid_i     (fop_valid),
      .fop_i           (fop),
      .fop_full_o      (stats_full),
      .retire_o        (retire),
      .host_valid_i    (st_host_valid),
      .host_i          (st_host),
      .host_ready_o    (st_host_ready),
      .host_rsp_valid_o(st_host_rsp_valid),
      .host_packets_o  (st_host_packets),
      .host_bytes_o    (st_host_bytes),
      .scan_valid_i    (scan_valid),
      .scan_rule_i     (scan_rule),
      .scan_ready_o    (scan_ready),
      .scan_rsp_valid_o(scan_rsp_valid),
      .scan_hit_o      (scan_hit)
  );

  // ===========================================================================
  // Aging
  // ===========================================================================
  inv_age #(
      .RULE_IDS(RULE_IDS)
  ) u_age (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .ready_o         (age_ready),
      .tick_i          (cfg.age_tick),
      .op_valid_i      (age_op_valid),
      .op_i            (age_op),
      .op_ready_o      (age_op_ready),
      .op_done_o       (age_op_done),
      .scan_valid_o    (scan_valid),
      .scan_rule_o     (scan_rule),
      .scan_ready_i    (scan_ready),
      .scan_rsp_valid_i(scan_rsp_valid),
      .scan_hit_i      (scan_hit),
      .evt_valid_o     (age_evt_valid),
      .evt_o           (age_evt),
      .evt_ready_i     (age_evt_ready)
  );

  // ===========================================================================
  // Counters
  // ===========================================================================
  always_comb begin
    port_cnt    = '0;
    port_cnt[0] = cnt;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_INIT(banks_in_range, (NUM_BANKS >= 2) && (NUM_BANKS <= MAX_BANKS))
  `INV_ASSERT_INIT(bank_entries_in_range, BANK_ENTRIES_OK)
  `INV_ASSERT_INIT(tcam_entries_in_range, TCAM_ENTRIES_OK)
  `INV_ASSERT_INIT(slice_bits_valid, (TCAM_SLICE_BITS == 8) || (TCAM_SLICE_BITS == 4))
  `INV_ASSERT_KNOWN(irq_known, irq_o, clk_i, rst_n)
  `INV_ASSERT_NEVER(graph_window_closed, graph_wr_valid, clk_i, rst_n)
  `INV_ASSERT_KNOWN(graph_forward_known, {graph_wr_addr, graph_wr_data, graph_rd_addr}, clk_i, rst_n)

endmodule
