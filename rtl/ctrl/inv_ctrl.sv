// =============================================================================
// inv_ctrl.sv : host control, command sequencing and queues
// =============================================================================

`include "inv_assert.svh"

module inv_ctrl
  import inv_pkg::*;
#(
    parameter  int unsigned NUM_BANKS       = 4,
    parameter  int unsigned BANK_ENTRIES    = 8192,
    parameter  int unsigned TCAM_ENTRIES    = 512,
    parameter  int unsigned TCAM_SLICE_BITS = 8,
    parameter  bit          LOOKUP_VARIANT  = 1'b0,
    localparam int unsigned ADDR_W          = inv_reg_pkg::ADDR_W
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // AXI4-Lite slave, 12-bit address
    input  logic                          s_axil_awvalid_i,
    output logic                          s_axil_awready_o,
    input  logic          [         11:0] s_axil_awaddr_i,
    input  logic          [          2:0] s_axil_awprot_i,
    input  logic                          s_axil_wvalid_i,
    output logic                          s_axil_wready_o,
    input  logic          [         31:0] s_axil_wdata_i,
    input  logic          [          3:0] s_axil_wstrb_i,
    output logic                          s_axil_bvalid_o,
    input  logic                          s_axil_bready_i,
    output logic          [          1:0] s_axil_bresp_o,
    input  logic                          s_axil_arvalid_i,
    output logic                          s_axil_arready_o,
    input  logic          [         11:0] s_axil_araddr_i,
    input  logic          [          2:0] s_axil_arprot_i,
    output logic                          s_axil_rvalid_o,
    input  logic                          s_axil_rready_i,
    output logic          [         31:0] s_axil_rdata_o,
    output logic          [          1:0] s_axil_rresp_o,
    output logic                          irq_o,
    output inv_cfg_t                      cfg_o,
    input  logic                          tables_ready_i,
    // lookup commands
    output logic                          lk_cmd_valid_o,
    output inv_cmd_t                      lk_cmd_o,
    input  logic                          lk_cmd_ready_i,
    input  logic                          lk_cpl_valid_i,
    input  inv_cpl_t                      lk_cpl_i,
    input  logic                          lk_rule_op_valid_i,
    input  inv_rule_op_t                  lk_rule_op_i,
    output logic                          lk_rule_op_done_o,
    // stats host port
    output logic                          st_host_valid_o,
    output inv_hop_t                      st_host_o,
    input  logic                          st_host_ready_i,
    input  logic                          st_host_rsp_valid_i,
    input  logic          [         63:0] st_host_packets_i,
    input  logic          [         63:0] st_host_bytes_i,
    // age
    output logic                          age_op_valid_o,
    output inv_rule_op_t                  age_op_o,
    input  logic                          age_op_ready_i,
    input  logic                          age_op_done_i,
    input  logic                          age_evt_valid_i,
    input  inv_evt_t                      age_evt_i,
    output logic                          age_evt_ready_o,
    // counters
    input  inv_port_cnt_t [NUM_PORTS-1:0] cnt_i,
    // parse graph registers
    output logic                          graph_wr_valid_o,
    output logic          [   ADDR_W-1:0] graph_wr_addr_o,
    output logic          [         31:0] graph_wr_data_o,
    input  logic                          graph_wr_error_i,
    output logic          [   ADDR_W-1:0] graph_rd_addr_o,
    input  logic          [         31:0] graph_rd_data_i,
    input  logic                          graph_rd_error_i,
    input  logic                          graph_irq_i
);

  localparam int unsigned RULE_IDS = rule_ids(NUM_BANKS, BANK_ENTRIES, TCAM_ENTRIES);
  localparam int unsigned CMD_DEPTH = 8;
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned NUM_BLOCKS = LOOKUP_VARIANT ? 1 : NUM_PORTS;
  localparam int unsigned BLOCK_W = clog2_min1(NUM_BLOCKS);

  // parse graph window of the nic: globals, state table, transition table
  localparam int unsigned GRAPH_RANGES = 3;
  localparam logic [GRAPH_RANGES-1:0][ADDR_W-1:0] GRAPH_FIRST = {
    inv_reg_pkg::REG_TRANS0_VALUE, inv_reg_pkg::REG_STATE0_A, inv_reg_pkg::REG_GRAPH_CTRL
  };
  localparam logic [GRAPH_RANGES-1:0][ADDR_W-1:0] GRAPH_LAST = {12'hBFC, 12'h4FC, 12'h2FC};

  // address bits 1:0 are ignored, as everywhere in the map
  function automatic logic in_graph(input logic [ADDR_W-1:2] word);
    logic hit;
    hit = 1'b0;
    for (int unsigned range = 0; range < GRAPH_RANGES; range++) begin
      hit = hit || ((word >= GRAPH_FIRST[range][ADDR_W-1:2])
          && (word <= GRAPH_LAST[range][ADDR_W-1:2]));
    end
    return hit && !LOOKUP_VARIANT;
  endfunction

  // ===========================================================================
  // AXI4-Lite slave
  // ===========================================================================

  logic              wr_valid;
  logic [ADDR_W-1:0] wr_addr;
  logic [      31:0] wr_data;
  logic              wr_error;
  logic [ADDR_W-1:0] rd_addr;
  logic [      31:0] rd_data;
  logic              rd_error;

  inv_ctrl_axil u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .wr_valid_o      (wr_valid),
      .wr_addr_o       (wr_addr),
      .wr_data_o       (wr_data),
      .wr_error_i      (wr_error),
      .rd_addr_o       (rd_addr),
      .rd_data_i       (rd_data),
      .rd_error_i      (rd_error)
  );

  // ===========================================================================
  // Parse graph window
  // ===========================================================================

  logic        wr_graph;
  logic        rd_graph;
  logic        regs_wr_error;
  logic [31:0] regs_rd_data;
  logic        regs_rd_error;

  assign wr_graph         = in_graph(wr_addr[ADDR_W-1:2]);
  assign rd_graph         = in_graph(rd_addr[ADDR_W-1:2]);

  assign graph_wr_valid_o = wr_valid && wr_graph;
  assign graph_wr_addr_o  = wr_addr;
  assign graph_wr_data_o  = wr_data;
  assign graph_rd_addr_o  = rd_addr;

  assign wr_error         = wr_graph ? graph_wr_error_i : regs_wr_error;
  assign rd_data          = rd_graph ? graph_rd_data_i : regs_rd_data;
  assign rd_error         = rd_graph ? graph_rd_error_i : regs_rd_error;

  // ===========================================================================
  // Registers
  // ===========================================================================

  inv_cmd_t               staged_cmd;
  logic                   doorbell;
  logic                   cmd_full;
  logic                   cmd_busy;
  logic                   cpl_pop;
  logic                   cpl_valid;
  inv_cpl_t               cpl_head;
  logic     [LEVEL_W-1:0] cpl_level;
  logic                   evt_pop;
  logic                   evt_valid;
  inv_evt_t               evt_head;
  logic     [LEVEL_W-1:0] evt_level;
  logic                   evt_refused;
  logic     [BLOCK_W-1:0] cnt_block;
  logic     [        3:0] cnt_index;
  logic     [       31:0] cnt_data;

  inv_ctrl_regs #(
      .NUM_BANKS      (NUM_BANKS),
      .BANK_ENTRIES   (BANK_ENTRIES),
      .TCAM_ENTRIES   (TCAM_ENTRIES),
      .TCAM_SLICE_BITS(TCAM_SLICE_BITS),
      .LOOKUP_VARIANT (LOOKUP_VARIANT),
      .QUEUE_DEPTH    (QUEUE_DEPTH)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_valid_i    (wr_valid && !wr_graph),
      .wr_addr_i     (wr_addr),
      .wr_data_i     (wr_data),
      .wr_error_o    (regs_wr_error),
      .rd_addr_i     (rd_addr),
      .rd_data_o     (regs_rd_data),
      .rd_error_o    (regs_rd_error),
      .cfg_o         (cfg_o),
      .tables_ready_i(tables_ready_i),
      .irq_o         (irq_o),
      .graph_irq_i   (graph_irq_i && !LOOKUP_VARIANT),
      .cmd_o         (staged_cmd),
      .doorbell_o    (doorbell),
      .cmd_full_i    (cmd_full),
      .cmd_busy_i    (cmd_busy),
      .cpl_pop_o     (cpl_pop),
      .cpl_valid_i   (cpl_valid),
      .cpl_head_i    (cpl_head),
      .cpl_level_i   (cpl_level),
      .evt_pop_o     (evt_pop),
      .evt_valid_i   (evt_valid),
      .evt_head_i    (evt_head),
      .evt_level_i   (evt_level),
      .evt_refused_i (evt_refused),
      .cnt_block_o   (cnt_block),
      .cnt_index_o   (cnt_index),
      .cnt_data_i    (cnt_data)
  );

  // ===========================================================================
  // Command sequencer
  // ===========================================================================

  logic     cpl_push;
  inv_cpl_t cpl;

  inv_ctrl_seq #(
      .RULE_IDS (RULE_IDS),
      .CMD_DEPTH(CMD_DEPTH),
      .CPL_DEPTH(QUEUE_DEPTH)
  ) u_seq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tables_ready_i     (tables_ready_i),
      .push_i             (doorbell),
      .cmd_i              (staged_cmd),
      .cmd_full_o         (cmd_full),
      .cmd_busy_o         (cmd_busy),
      .cpl_level_i        (cpl_level),
      .cpl_push_o         (cpl_push),
      .cpl_o              (cpl),
      .lk_cmd_valid_o     (lk_cmd_valid_o),
      .lk_cmd_o           (lk_cmd_o),
      .lk_cmd_ready_i     (lk_cmd_ready_i),
      .lk_cpl_valid_i     (lk_cpl_valid_i),
      .lk_cpl_i           (lk_cpl_i),
      .lk_rule_op_valid_i (lk_rule_op_valid_i),
      .lk_rule_op_i       (lk_rule_op_i),
      .lk_rule_op_done_o  (lk_rule_op_done_o),
      .st_host_valid_o    (st_host_valid_o),
      .st_host_o          (st_host_o),
      .st_host_ready_i    (st_host_ready_i),
      .st_host_rsp_valid_i(st_host_rsp_valid_i),
      .st_host_packets_i  (st_host_packets_i),
      .st_host_bytes_i    (st_host_bytes_i),
      .age_op_valid_o     (age_op_valid_o),
      .age_op_o           (age_op_o),
      .age_op_ready_i     (age_op_ready_i),
      .age_op_done_i      (age_op_done_i)
  );

  // ===========================================================================
  // Completion and event queues
  // ===========================================================================

  inv_ctrl_queues #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_queues (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cpl_push_i   (cpl_push),
      .cpl_i        (cpl),
      .cpl_pop_i    (cpl_pop),
      .cpl_valid_o  (cpl_valid),
      .cpl_head_o   (cpl_head),
      .cpl_level_o  (cpl_level),
      .evt_valid_i  (age_evt_valid_i),
      .evt_i        (age_evt_i),
      .evt_ready_o  (age_evt_ready_o),
      .evt_pop_i    (evt_pop),
      .evt_valid_o  (evt_valid),
      .evt_head_o   (evt_head),
      .evt_level_o  (evt_level),
      .evt_refused_o(evt_refused)
  );

  // ===========================================================================
  // Per-port counters
  // ===========================================================================

  inv_ctrl_counters #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_counters (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cnt_i     (cnt_i),
      .rd_block_i(cnt_block),
      .rd_index_i(cnt_index),
      .rd_data_o (cnt_data)
  );

  // Protection and byte strobes are ignored, a write always writes a whole
  // register. They are only checked for being driven.
  `INV_ASSERT_INIT(ctrl_rule_ids, RULE_IDS <= MAX_RULE_IDS)
  `INV_ASSERT(ctrl_aw_known, s_axil_awvalid_i |-> !$isunknown({s_axil_awaddr_i, s_axil_awprot_i}))
  `INV_ASSERT(ctrl_w_known, s_axil_wvalid_i |-> !$isunknown({s_axil_wdata_i, s_axil_wstrb_i}))
  `INV_ASSERT_NEVER(ctrl_graph_in_lookup, graph_wr_valid_o && LOOKUP_VARIANT)
  `INV_ASSERT(ctrl_ar_known, s_axil_arvalid_i |-> !$isunknown({s_axil_araddr_i, s_axil_arprot_i}))

endmodule
