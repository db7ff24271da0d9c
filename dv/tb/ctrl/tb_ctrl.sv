// =============================================================================
// tb_ctrl.sv : inv_ctrl testbench with behavioural unit responders
// =============================================================================

`timescale 1ns / 1ps

module tb_ctrl
  import inv_pkg::*;
  import inv_tb_pkg::*;
  import inv_reg_pkg::*;
#(
    parameter int unsigned NUM_BANKS       = 4,
    parameter int unsigned BANK_ENTRIES    = 8192,
    parameter int unsigned TCAM_ENTRIES    = 512,
    parameter int unsigned TCAM_SLICE_BITS = 8
);

  localparam int unsigned RULE_IDS = rule_ids(NUM_BANKS, BANK_ENTRIES, TCAM_ENTRIES);
  localparam int unsigned MAX_CYCLES = 200000;

  // ===========================================================================
  // Clock, reset, DUTs (nic and lookup variant)
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  bit                            lookup_sel;

  logic                          awvalid;
  logic          [         11:0] awaddr;
  logic          [          2:0] awprot;
  logic                          wvalid;
  logic          [         31:0] wdata;
  logic          [          3:0] wstrb;
  logic                          bready;
  logic                          arvalid;
  logic          [         11:0] araddr;
  logic          [          2:0] arprot;
  logic                          rready;
  logic                          tables_ready;

  logic                          lk_cmd_ready;
  logic                          lk_cpl_valid;
  inv_cpl_t                      lk_cpl;
  logic                          lk_rule_op_valid;
  inv_rule_op_t                  lk_rule_op;
  logic                          st_host_ready;
  logic                          st_host_rsp_valid;
  logic          [         63:0] st_host_packets;
  logic          [         63:0] st_host_bytes;
  logic                          age_op_ready;
  logic                          age_op_done;
  logic                          age_evt_valid;
  inv_evt_t                      age_evt;
  inv_port_cnt_t [NUM_PORTS-1:0] cnt;
  logic                          graph_irq;

  // ===========================================================================
  // Parse graph responder: answers depend on the address and data only
  // ===========================================================================

  function automatic logic [31:0] graph_rd_data_of(input logic [11:0] addr);
    return {addr[11:2], 2'b01, ~addr[11:2], 10'h2A5};
  endfunction

  function automatic logic graph_rd_error_of(input logic [11:0] addr);
    return addr[4:2] == 3'd5;
  endfunction

  function automatic logic graph_wr_error_of(input logic [11:0] addr, input logic [31:0] data);
    return addr[5:2] == 4'd9 || data[31:28] == 4'hE;
  endfunction

  typedef struct packed {
    logic         awready;
    logic         wready;
    logic         bvalid;
    logic [1:0]   bresp;
    logic         arready;
    logic         rvalid;
    logic [31:0]  rdata;
    logic [1:0]   rresp;
    logic         irq;
    inv_cfg_t     cfg;
    logic         lk_cmd_valid;
    inv_cmd_t     lk_cmd;
    logic         lk_rule_op_done;
    logic         st_host_valid;
    inv_hop_t     st_host;
    logic         age_op_valid;
    inv_rule_op_t age_op;
    logic         age_evt_ready;
    logic         graph_wr_valid;
    logic [11:0]  graph_wr_addr;
    logic [31:0]  graph_wr_data;
    logic [11:0]  graph_rd_addr;
  } dut_out_t;

  dut_out_t out_nic;
  dut_out_t out_lk;
  dut_out_t dut;

  assign dut = lookup_sel ? out_lk : out_nic;

  for (genvar variant = 0; variant < 2; variant++) begin : g_dut
    dut_out_t out;
    logic     sel;

    assign sel = (variant == 1) == lookup_sel;

    inv_ctrl #(
        .NUM_BANKS      (NUM_BANKS),
        .BANK_ENTRIES   (BANK_ENTRIES),
        .TCAM_ENTRIES   (TCAM_ENTRIES),
        .TCAM_SLICE_BITS(TCAM_SLICE_BITS),
        .LOOKUP_VARIANT (variant == 1)
    ) u_dut (
        .clk_i              (clk),
        .rst_ni             (rst_n),
        .s_axil_awvalid_i   (awvalid && sel),
        .s_axil_awready_o   (out.awready),
        .s_axil_awaddr_i    (awaddr),
        .s_axil_awprot_i    (awprot),
        .s_axil_wvalid_i    (wvalid && sel),
        .s_axil_wready_o    (out.wready),
        .s_axil_wdata_i     (wdata),
        .s_axil_wstrb_i     (wstrb),
        .s_axil_bvalid_o    (out.bvalid),
        .s_axil_bready_i    (bready && sel),
        .s_axil_bresp_o     (out.bresp),
        .s_axil_arvalid_i   (arvalid && sel),
        .s_axil_arready_o   (out.arready),
        .s_axil_araddr_i    (araddr),
        .s_axil_arprot_i    (arprot),
        .s_axil_rvalid_o    (out.rvalid),
        .s_axil_rready_i    (rready && sel),
        .s_axil_rdata_o     (out.rdata),
        .s_axil_rresp_o     (out.rresp),
        .irq_o              (out.irq),
        .cfg_o              (out.cfg),
        .tables_ready_i     (tables_ready),
        .lk_cmd_valid_o     (out.lk_cmd_valid),
        .lk_cmd_o           (out.lk_cmd),
        .lk_cmd_ready_i     (lk_cmd_ready && sel),
        .lk_cpl_valid_i     (lk_cpl_valid && sel),
        .lk_cpl_i           (lk_cpl),
        .lk_rule_op_valid_i (lk_rule_op_valid && sel),
        .lk_rule_op_i       (lk_rule_op),
        .lk_rule_op_done_o  (out.lk_rule_op_done),
        .st_host_valid_o    (out.st_host_valid),
        .st_host_o          (out.st_host),
        .st_host_ready_i    (st_host_ready && sel),
        .st_host_rsp_valid_i(st_host_rsp_valid && sel),
        .st_host_packets_i  (st_host_packets),
        .st_host_bytes_i    (st_host_bytes),
        .age_op_valid_o     (out.age_op_valid),
        .age_op_o           (out.age_op),
        .age_op_ready_i     (age_op_ready && sel),
        .age_op_done_i      (age_op_done && sel),
        .age_evt_valid_i    (age_evt_valid && sel),
        .age_evt_i          (age_evt),
        .age_evt_ready_o    (out.age_evt_ready),
        .cnt_i              (sel ? cnt : '0),
        .graph_wr_valid_o   (out.graph_wr_valid),
        .graph_wr_addr_o    (out.graph_wr_addr),
        .graph_wr_data_o    (out.graph_wr_data),
        .graph_wr_error_i   (graph_wr_error_of(out.graph_wr_addr, out.graph_wr_data)),
        .graph_rd_addr_o    (out.graph_rd_addr),
        .graph_rd_data_i    (graph_rd_data_of(out.graph_rd_addr)),
        .graph_rd_error_i   (graph_rd_error_of(out.graph_rd_addr)),
        .graph_irq_i        (graph_irq && sel)
    );

    if (variant == 1) begin : g_lk
      assign out_lk = out;
    end else begin : g_nic
      assign out_nic = out;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `include "tb_checks.svh"

  function automatic void check_eq(input logic [63:0] got, input logic [63:0] want,
                                   input string what);
    checks++;
    if (got !== want) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
  endfunction

  // ===========================================================================
  // AXI4-Lite master, fed from a queue of register ops one at a time
  // ===========================================================================

  localparam int MODE_TOGETHER = 0;
  localparam int MODE_AW_FIRST = 1;
  localparam int MODE_W_FIRST = 2;

  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [1:0]  resp;
    bit          check_data;
    bit          store;
  } reg_op_t;

  reg_op_t            ops           [$];
  reg_op_t            cur_op;
  bit                 op_busy;
  int unsigned        op_cycles;
  bit                 aw_done;
  bit                 w_done;
  bit                 ar_done;
  int                 wr_mode;
  logic        [ 1:0] addr_low;
  logic        [ 3:0] wr_strb;
  logic        [31:0] results       [$];
  int unsigned        ready_percent;

  function automatic void axi_drive();
    if (!op_busy && ops.size() != 0) begin
      cur_op    = ops.pop_front();
      op_busy   = 1'b1;
      op_cycles = 0;
      aw_done   = 1'b0;
      w_done    = 1'b0;
      ar_done   = 1'b0;
      wr_mode   = $urandom_range(2);
      // address bits 1:0 and the strobes are ignored by the block
      addr_low  = 2'($urandom_range(3));
      wr_strb   = ($urandom_range(3) == 0) ? 4'($urandom_range(15)) : 4'hF;
    end
    awvalid = op_busy && cur_op.write && !aw_done && (wr_mode != MODE_W_FIRST || w_done);
    awaddr  = awvalid ? (cur_op.addr | 12'(addr_low)) : 12'hFFF;
    awprot  = 3'($urandom_range(7));
    wvalid  = op_busy && cur_op.write && !w_done && (wr_mode != MODE_AW_FIRST || aw_done);
    wdata   = wvalid ? cur_op.data : 32'hDEAD_BEEF;
    wstrb   = wr_strb;
    bready  = $urandom_range(99) < ready_percent;
    arvalid = op_busy && !cur_op.write && !ar_done;
    araddr  = arvalid ? (cur_op.addr | 12'(addr_low)) : 12'hFFF;
    arprot  = 3'($urandom_range(7));
    rready  = $urandom_range(99) < ready_percent;
  endfunction

  int unsigned graph_forwards;
  int unsigned graph_window_writes;

  function automatic void axi_sample();
    if (dut.graph_wr_valid) begin
      graph_forwards++;
      check(op_busy && cur_op.write && aw_done && w_done && !lookup_sel && in_graph_window(
            cur_op.addr), "graph write forwarded outside the window");
      check(dut.graph_wr_addr[11:2] == cur_op.addr[11:2] && dut.graph_wr_data == cur_op.data,
            "forwarded graph write differs from the access");
    end
    if (awvalid && dut.awready) aw_done = 1'b1;
    if (wvalid && dut.wready) w_done = 1'b1;
    if (dut.bvalid && bready) begin
      if (!(op_busy && cur_op.write && aw_done && w_done)) begin
        fail("write response without a write");
      end else begin
        check_eq(64'(dut.bresp), 64'(cur_op.resp), $sformatf("write response of 0x%03h", cur_op.addr
                 ));
        if (in_graph_window(cur_op.addr) && !lookup_sel) graph_window_writes++;
        op_busy = 1'b0;
      end
    end
    if (arvalid && dut.arready) ar_done = 1'b1;
    if (dut.rvalid && rready) begin
      if (!(op_busy && !cur_op.write && ar_done)) begin
        fail("read response without a read");
      end else begin
        check_eq(64'(dut.rresp), 64'(cur_op.resp), $sformatf("read response of 0x%03h", cur_op.addr
                 ));
        if (cur_op.check_data) begin
          check_eq(64'(dut.rdata), 64'(cur_op.data), $sformatf("register 0x%03h", cur_op.addr));
        end
        if (cur_op.store) results.push_back(dut.rdata);
        op_busy = 1'b0;
      end
    end
    if (op_busy) begin
      op_cycles++;
      if (op_cycles == 200) fail($sformatf("access to 0x%03h got no response", cur_op.addr));
    end
  endfunction

  function automatic void q_write_resp(input logic [11:0] addr, input logic [31:0] data,
                                       input logic [1:0] resp);
    ops.push_back('{write: 1'b1, addr: addr, data: data, resp: resp, check_data: 1'b0,
                  store: 1'b0});
  endfunction

  function automatic void q_write(input logic [11:0] addr, input logic [31:0] data);
    q_write_resp(addr, data, 2'b00);
  endfunction

  function automatic void q_read_resp(input logic [11:0] addr, input logic [31:0] want,
                                      input logic [1:0] resp);
    ops.push_back('{write: 1'b0, addr: addr, data: want, resp: resp, check_data: 1'b1,
                  store: 1'b0});
  endfunction

  function automatic void q_read(input logic [11:0] addr, input logic [31:0] want);
    q_read_resp(addr, want, 2'b00);
  endfunction

  function automatic void q_store(input logic [11:0] addr);
    ops.push_back('{write: 1'b0, addr: addr, data: '0, resp: 2'b00, check_data: 1'b0,
                  store: 1'b1});
  endfunction

  function automatic bit write_in(input logic [11:0] addr);
    return op_busy && cur_op.write && (cur_op.addr == addr) && aw_done && w_done;
  endfunction

  // ===========================================================================
  // Lookup responder: takes a command, raises its rule op, completes
  // ===========================================================================

  typedef enum int {
    LK_IDLE,
    LK_RULE_OP,
    LK_DELAY,
    LK_HOLD
  } lk_state_e;

  lk_state_e   lk_state;
  inv_cmd_t    lk_cur;
  int unsigned lk_delay;
  int unsigned lk_ready_percent;
  // completions the responder may still give, negative for any number
  int          lk_allow;
  int unsigned lk_commands;
  bit          rop_stats_seen;
  bit          rop_age_seen;
  bit          rop_age_done_seen;
  inv_cmd_t    lk_expect         [$];

  // status the responder gives a command, a function of its fields
  function automatic inv_status_e lk_status(input inv_cmd_t cmd);
    return (cmd.prio[3:0] < 4'd6) ? inv_status_e'(cmd.prio[3:0]) : ST_OK;
  endfunction

  function automatic bit has_rule_op(input inv_cmd_t cmd);
    return (lk_status(cmd) == ST_OK) &&
        (cmd.opcode inside {CMD_EXACT_INSERT, CMD_EXACT_DELETE, CMD_EXACT_MODIFY, CMD_TCAM_WRITE,
                            CMD_TCAM_MODIFY, CMD_TCAM_DELETE});
  endfunction

  function automatic inv_rule_op_t rule_op_of(input inv_cmd_t cmd);
    inv_rule_op_t op;
    op.rule_id = cmd.rule_id;
    op.timeout = cmd.timeout;
    case (cmd.opcode)
      CMD_EXACT_INSERT, CMD_TCAM_WRITE:  op.kind = RULE_PREP;
      CMD_EXACT_MODIFY, CMD_TCAM_MODIFY: op.kind = RULE_TIMEOUT;
      default:                           op.kind = RULE_DEACTIVATE;
    endcase
    return op;
  endfunction

  function automatic void lk_drive();
    lk_cmd_ready     = (lk_state == LK_IDLE) && ($urandom_range(99) < lk_ready_percent);
    lk_rule_op_valid = (lk_state == LK_RULE_OP);
    lk_cpl_valid     = 1'b0;
    if (lk_state == LK_DELAY && lk_delay == 0 && lk_allow != 0) begin
      lk_cpl_valid  = 1'b1;
      lk_cpl        = '0;
      lk_cpl.tag    = lk_cur.tag;
      lk_cpl.opcode = lk_cur.opcode;
      lk_cpl.status = lk_status(lk_cur);
    end
  endfunction

  function automatic void lk_sample();
    if (dut.lk_rule_op_done && lk_state != LK_RULE_OP) fail("rule op done without a rule op");
    if (dut.lk_cmd_valid) begin
      check(tables_ready, "command dispatched while tables not ready");
    end
    case (lk_state)
      LK_IDLE: begin
        if (dut.lk_cmd_valid && lk_cmd_ready) begin
          lk_cur = dut.lk_cmd;
          lk_commands++;
          if (lk_expect.size() == 0) begin
            fail("lookup command that was not expected");
          end else begin
            inv_cmd_t want;
            want = lk_expect.pop_front();
            check(
                lk_cur === want, $sformatf(
                "lookup command tag %0h differs from the staged one (tag %0h)", lk_cur.tag, want.tag
                ));
          end
          lk_delay = $urandom_range(12);
          if (has_rule_op(lk_cur)) begin
            lk_state          = LK_RULE_OP;
            lk_rule_op        = rule_op_of(lk_cur);
            rop_stats_seen    = 1'b0;
            rop_age_seen      = 1'b0;
            rop_age_done_seen = 1'b0;
          end else begin
            lk_state = LK_DELAY;
          end
        end
      end
      LK_RULE_OP: begin
        if (dut.lk_rule_op_done) begin
          check(rop_age_done_seen, "rule op done before its age op was done");
          check(rop_stats_seen || lk_rule_op.kind != RULE_PREP,
                "rule op done before its counters were cleared");
          lk_state = LK_DELAY;
        end
      end
      LK_DELAY: begin
        if (lk_cpl_valid) begin
          lk_state = LK_IDLE;
          if (lk_allow > 0) lk_allow--;
        end else if (lk_delay != 0) begin
          lk_delay--;
        end
      end
      default: ;
    endcase
  endfunction

  // ===========================================================================
  // Stats responder: counters per rule, answers after a random delay
  // ===========================================================================

  longint unsigned st_pk            [int unsigned];
  longint unsigned st_by            [int unsigned];
  int unsigned     st_ready_percent;
  int unsigned     st_delay;
  bit              st_busy;
  inv_hop_t        st_cur;
  int unsigned     st_reads;

  function automatic longint unsigned stats_packets(input int unsigned rule);
    if (!st_pk.exists(rule)) st_pk[rule] = {32'(rule) * 32'd7919, 32'(rule) ^ 32'h5A5A_0F0F};
    return st_pk[rule];
  endfunction

  function automatic longint unsigned stats_bytes(input int unsigned rule);
    if (!st_by.exists(rule)) st_by[rule] = {32'(rule) ^ 32'hA5A5_1234, 32'(rule) * 32'd104729};
    return st_by[rule];
  endfunction

  function automatic void st_drive();
    st_host_ready     = !st_busy && ($urandom_range(99) < st_ready_percent);
    st_host_rsp_valid = st_busy && (st_delay == 0);
    st_host_packets   = 'x;
    st_host_bytes     = 'x;
    if (st_host_rsp_valid) begin
      st_host_packets = stats_packets(int'(st_cur.rule_id));
      st_host_bytes   = stats_bytes(int'(st_cur.rule_id));
    end
  endfunction

  function automatic void st_sample();
    if (st_host_rsp_valid) begin
      if (st_cur.kind != HOP_READ) begin
        st_pk[int'(st_cur.rule_id)] = 0;
        st_by[int'(st_cur.rule_id)] = 0;
      end
      st_busy = 1'b0;
    end else if (st_busy) begin
      st_delay--;
    end
    if (dut.st_host_valid && st_host_ready) begin
      st_cur   = dut.st_host;
      st_busy  = 1'b1;
      st_delay = $urandom_range(15);
      if (st_cur.kind == HOP_CLEAR) begin
        check(
            lk_state == LK_RULE_OP && lk_rule_op.kind == RULE_PREP
              && st_cur.rule_id == lk_rule_op.rule_id,
            "counter clear outside a RULE_PREP");
        rop_stats_seen = 1'b1;
      end else begin
        st_reads++;
        check(lk_state == LK_IDLE, "counter read while a lookup command runs");
      end
    end
  endfunction

  // ===========================================================================
  // Age responder: ops and offered events
  // ===========================================================================

  int unsigned age_ready_percent;
  int unsigned age_delay;
  bit          age_busy;
  inv_evt_t    evt_offer         [$];
  int unsigned evt_offered;
  int unsigned evt_taken;
  int unsigned evt_refused;
  inv_evt_t    evt_expect        [$];

  function automatic void age_drive();
    age_op_ready  = !age_busy && ($urandom_range(99) < age_ready_percent);
    age_op_done   = age_busy && (age_delay == 0);
    age_evt_valid = evt_offer.size() != 0;
    age_evt       = age_evt_valid ? evt_offer[0] : '0;
  endfunction

  function automatic void age_sample();
    if (age_op_done) begin
      age_busy          = 1'b0;
      rop_age_done_seen = 1'b1;
    end else if (age_busy) begin
      age_delay--;
    end
    if (dut.age_op_valid && age_op_ready) begin
      check(lk_state == LK_RULE_OP && !rop_age_seen, "age op outside a rule op");
      check(dut.age_op === lk_rule_op, "age op differs from the rule op");
      rop_age_seen = 1'b1;
      age_busy     = 1'b1;
      age_delay    = $urandom_range(10);
    end
    // an event is offered for one cycle and is either taken or refused
    if (age_evt_valid) begin
      inv_evt_t evt;
      evt = evt_offer.pop_front();
      evt_offered++;
      if (dut.age_evt_ready) begin
        evt_taken++;
        evt_expect.push_back(evt);
      end else begin
        evt_refused++;
      end
    end
  endfunction

  // ===========================================================================
  // Counter pulses
  // ===========================================================================

  bit              cnt_on;
  longint unsigned cnt_model[NUM_PORTS][16];

  function automatic void cnt_drive();
    cnt = '0;
    if (!cnt_on) return;
    for (int port = 0; port < NUM_PORTS; port++) begin
      cnt[port].frame_in         = $urandom_range(3) == 0;
      cnt[port].bytes_in         = LEN_W'($urandom_range(16383));
      cnt[port].hit              = $urandom_range(2) == 0;
      cnt[port].miss             = $urandom_range(4) == 0;
      cnt[port].drop_runt        = $urandom_range(9) == 0;
      cnt[port].drop_mac_err     = $urandom_range(9) == 0;
      cnt[port].drop_oversize    = $urandom_range(9) == 0;
      cnt[port].drop_not_ready   = $urandom_range(9) == 0;
      cnt[port].drop_late        = $urandom_range(9) == 0;
      cnt[port].drop_output_full = $urandom_range(9) == 0;
      cnt[port].drop_action      = $urandom_range(9) == 0;
      cnt[port].drop_ttl         = $urandom_range(9) == 0;
      cnt[port].drop_miss        = $urandom_range(9) == 0;
      cnt[port].exc_sent         = $urandom_range(9) == 0;
      cnt[port].exc_refused      = $urandom_range(9) == 0;
      cnt[port].edit_host        = $urandom_range(9) == 0;
    end
  endfunction

  function automatic void cnt_sample();
    int unsigned blocks;
    blocks = lookup_sel ? 1 : NUM_PORTS;
    for (int port = 0; port < blocks; port++) begin
      inv_port_cnt_t pulse;
      pulse = cnt[port];
      cnt_model[port][0] += longint'(pulse.frame_in);
      cnt_model[port][1] += pulse.frame_in ? longint'(pulse.bytes_in) : 0;
      cnt_model[port][2] += longint'(pulse.hit);
      cnt_model[port][3] += longint'(pulse.miss);
      cnt_model[port][4] += longint'(pulse.drop_runt);
      cnt_model[port][5] += longint'(pulse.drop_mac_err);
      cnt_model[port][6] += longint'(pulse.drop_oversize);
      cnt_model[port][7] += longint'(pulse.drop_not_ready);
      cnt_model[port][8] += longint'(pulse.drop_late);
      cnt_model[port][9] += longint'(pulse.drop_output_full);
      cnt_model[port][10] += longint'(pulse.drop_action);
      cnt_model[port][11] += longint'(pulse.drop_ttl);
      cnt_model[port][12] += longint'(pulse.drop_miss);
      cnt_model[port][13] += longint'(pulse.exc_sent);
      cnt_model[port][14] += longint'(pulse.exc_refused);
      cnt_model[port][15] += longint'(pulse.edit_host);
    end
  endfunction

  // ===========================================================================
  // TOKEN_CFG write strobes
  // ===========================================================================

  int unsigned token_pulses[NUM_PORTS];
  logic [19:0] token_value[NUM_PORTS];

  function automatic void token_sample();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (dut.cfg.token_write[port]) begin
        token_pulses[port]++;
        token_value[port] = {dut.cfg.token_burst[port], dut.cfg.token_period[port]};
      end
    end
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  `include "tb_cycles.svh"

  bit in_reset_checks;

  always begin
    start_cycle();
    axi_drive();
    lk_drive();
    st_drive();
    age_drive();
    cnt_drive();
    #1;
    if (rst_n) begin
      axi_sample();
      lk_sample();
      st_sample();
      age_sample();
      cnt_sample();
      token_sample();
    end else if (in_reset_checks) begin
      check(!dut.awready && !dut.wready && !dut.arready, "AXI ready in reset");
      check(
          !dut.bvalid && !dut.rvalid && !dut.lk_cmd_valid && !dut.st_host_valid
            && !dut.age_op_valid && !dut.age_evt_ready && !dut.irq && (dut.cfg.token_write == '0),
          "output active in reset");
    end
    end_cycle();
  end

  // ===========================================================================
  // Expected values written from the register map
  // ===========================================================================

  function automatic logic [31:0] config_value(input bit lookup);
    return {
      15'd0,
      lookup,
      4'(TCAM_SLICE_BITS),
      4'($clog2(TCAM_ENTRIES)),
      4'($clog2(BANK_ENTRIES)),
      4'(NUM_BANKS)
    };
  endfunction

  // ID of release 1.0: block "INV", major 1, minor 0
  localparam logic [31:0] ID_READ = {24'h494E56, 4'd1, 4'd0};

  // staging families: 16 key words, 16 mask words, 8 action words
  localparam int unsigned STAGE_KEY_WORDS = 16;
  localparam int unsigned STAGE_ACT_WORDS = 8;

  // mapped offsets of the summary table, first and last register
  typedef struct packed {
    logic [11:0] first;
    logic [11:0] last;
    logic        nic_only;
  } map_range_t;

  localparam map_range_t MAP[8] = '{
      '{first: 12'h000, last: 12'h030, nic_only: 1'b0},
      '{first: 12'h040, last: 12'h058, nic_only: 1'b0},
      '{first: 12'h0A0, last: 12'h0D4, nic_only: 1'b0},
      '{first: 12'h0E0, last: 12'h0EC, nic_only: 1'b0},
      '{first: 12'h100, last: 12'h13C, nic_only: 1'b0},
      '{first: 12'h140, last: 12'h17C, nic_only: 1'b1},
      '{first: 12'h200, last: 12'h23C, nic_only: 1'b0},
      '{first: 12'h240, last: 12'h27C, nic_only: 1'b0}
  };

  // the parse graph window, forwarded in the nic and unmapped in the lookup
  // variant
  function automatic bit in_graph_window(input logic [11:0] addr);
    return (addr >= 12'h280 && addr <= 12'h2FF) || (addr >= 12'h400 && addr <= 12'h4FF)
        || (addr >= 12'h800 && addr <= 12'hBFF);
  endfunction

  function automatic bit mapped(input logic [11:0] addr, input bit lookup);
    foreach (MAP[idx]) begin
      if (addr >= MAP[idx].first && addr <= MAP[idx].last && !(lookup && MAP[idx].nic_only)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // staged command built from the field layout of the staging registers
  typedef struct {
    logic [31:0] ctrl;
    logic [31:0] rule;
    logic [31:0] prio;
    logic [31:0] slot;
    logic [31:0] prof;
    logic [31:0] seed;
    logic [31:0] key[STAGE_KEY_WORDS];
    logic [31:0] mask[STAGE_KEY_WORDS];
    logic [31:0] act[STAGE_ACT_WORDS];
  } staging_t;

  staging_t staging;

  function automatic inv_cmd_t cmd_of(input staging_t stage);
    inv_cmd_t                          cmd;
    logic     [32*STAGE_KEY_WORDS-1:0] key_bits;
    logic     [32*STAGE_KEY_WORDS-1:0] mask_bits;
    logic     [32*STAGE_ACT_WORDS-1:0] act_bits;
    for (int idx = 0; idx < STAGE_KEY_WORDS; idx++) begin
      key_bits[32*idx+:32]  = stage.key[idx];
      mask_bits[32*idx+:32] = stage.mask[idx];
    end
    for (int idx = 0; idx < STAGE_ACT_WORDS; idx++) begin
      act_bits[32*idx+:32] = stage.act[idx];
    end
    cmd                    = '0;
    cmd.opcode             = inv_opcode_e'(stage.ctrl[3:0]);
    cmd.bank               = stage.ctrl[6:4];
    cmd.clear              = stage.ctrl[7];
    cmd.tag                = stage.ctrl[31:16];
    cmd.rule_id            = stage.rule[17:0];
    cmd.prio               = stage.prio[15:0];
    cmd.timeout            = stage.prio[31:16];
    cmd.slot               = stage.slot[10:0];
    cmd.retire_slot        = stage.slot[26:16];
    cmd.retire_en          = stage.slot[31];
    cmd.profile.field_en   = stage.prof[14:0];
    cmd.profile.src_prefix = stage.prof[23:16];
    cmd.profile.dst_prefix = stage.prof[31:24];
    cmd.profile.seed       = stage.seed;
    cmd.key                = inv_key_t'(key_bits);
    cmd.mask               = mask_bits;
    cmd.action             = inv_action_t'(act_bits[ACTION_W-1:0]);
    return cmd;
  endfunction

  // reserved bits of each staging register
  localparam logic [31:0] CTRL_FIELDS = 32'hFFFF_00FF;
  localparam logic [31:0] RULE_FIELDS = 32'h0003_FFFF;
  localparam logic [31:0] SLOT_FIELDS = 32'h87FF_07FF;
  localparam logic [31:0] PROF_FIELDS = 32'hFFFF_7FFF;
  localparam logic [31:0] ACT7_FIELDS = 32'h0000_03FF;

  task automatic wait_ops();
    while (ops.size() != 0 || op_busy) step();
  endtask

  function automatic void stage_random(input inv_opcode_e opcode, input int unsigned rule);
    staging.ctrl = ($urandom & CTRL_FIELDS & ~32'hF) | 32'(opcode);
    staging.rule = 32'(rule);
    staging.prio = $urandom;
    staging.slot = $urandom & SLOT_FIELDS;
    staging.prof = $urandom & PROF_FIELDS;
    staging.seed = $urandom;
    for (int idx = 0; idx < STAGE_KEY_WORDS; idx++) begin
      staging.key[idx]  = $urandom;
      staging.mask[idx] = $urandom;
    end
    for (int idx = 0; idx < STAGE_ACT_WORDS; idx++) begin
      staging.act[idx] = (idx == 7) ? ($urandom & ACT7_FIELDS) : $urandom;
    end
    // a usable action kind (bits 9:8 of ACT7), as the tests that hold
    // commands at the lookup port need; kind 3 is staged on purpose elsewhere
    staging.act[7][9:8] = 2'($urandom_range(2));
    // reserved bits written as ones, to check that they are dropped
    q_write(REG_CMD_CTRL, staging.ctrl | ~CTRL_FIELDS);
    q_write(REG_CMD_RULE, staging.rule);
    q_write(REG_CMD_PRIO, staging.prio);
    q_write(REG_CMD_SLOT, staging.slot | ~SLOT_FIELDS);
    q_write(REG_CMD_PROF, staging.prof | ~PROF_FIELDS);
    q_write(REG_CMD_SEED, staging.seed);
    for (int idx = 0; idx < STAGE_KEY_WORDS; idx++) begin
      q_write(REG_CMD_KEY0 + 12'(4 * idx), staging.key[idx]);
      q_write(REG_CMD_MASK0 + 12'(4 * idx), staging.mask[idx]);
    end
    for (int idx = 0; idx < STAGE_ACT_WORDS; idx++) begin
      q_write(REG_CMD_ACT0 + 12'(4 * idx), staging.act[idx] | ((idx == 7) ? ~ACT7_FIELDS : 0));
    end
  endfunction

  // only the fields a test changes between commands
  function automatic void stage_small(input inv_opcode_e opcode, input int unsigned rule,
                                      input logic [15:0] tag, input logic [15:0] prio,
                                      input bit clear);
    staging.ctrl = {tag, 8'd0, clear, 3'd0, 4'(opcode)};
    staging.rule = 32'(rule);
    staging.prio = {staging.prio[31:16], prio};
    q_write(REG_CMD_CTRL, staging.ctrl);
    q_write(REG_CMD_RULE, staging.rule);
    q_write(REG_CMD_PRIO, staging.prio);
  endfunction

  // ===========================================================================
  // Reference model of commands and completions
  // ===========================================================================

  inv_cpl_t        cpl_expect[$];
  longint unsigned ref_pk    [int unsigned];
  longint unsigned ref_by    [int unsigned];
  int unsigned     doorbells;

  // the reference starts from the same per-rule values as the responder
  function automatic void stats_ref(input int unsigned rule);
    if (!ref_pk.exists(rule)) begin
      ref_pk[rule] = {32'(rule) * 32'd7919, 32'(rule) ^ 32'h5A5A_0F0F};
      ref_by[rule] = {32'(rule) ^ 32'hA5A5_1234, 32'(rule) * 32'd104729};
    end
  endfunction

  function automatic bit writes_action(input inv_cmd_t cmd);
    return cmd.opcode inside {CMD_EXACT_INSERT, CMD_EXACT_MODIFY, CMD_TCAM_WRITE, CMD_TCAM_MODIFY};
  endfunction

  // an action of kind 3 is refused with BAD_ARG before the tables see it
  function automatic bit reserved_action(input inv_cmd_t cmd);
    return writes_action(cmd) && (2'(cmd.action.kind) == 2'd3);
  endfunction

  function automatic bit goes_to_lookup(input inv_cmd_t cmd);
    return !reserved_action(cmd) &&
        (cmd.opcode inside {CMD_EXACT_INSERT, CMD_EXACT_DELETE, CMD_EXACT_MODIFY, CMD_TCAM_WRITE,
                            CMD_TCAM_MODIFY, CMD_TCAM_DELETE, CMD_PROFILE_SET});
  endfunction

  function automatic inv_cpl_t expected_cpl(input inv_cmd_t cmd);
    inv_cpl_t    cpl;
    int unsigned rule;
    cpl        = '0;
    cpl.tag    = cmd.tag;
    cpl.opcode = cmd.opcode;
    rule       = int'(cmd.rule_id);
    if (goes_to_lookup(cmd)) begin
      cpl.status = lk_status(cmd);
      if (has_rule_op(cmd) && rule_op_of(cmd).kind == RULE_PREP) begin
        stats_ref(rule);
        ref_pk[rule] = 0;
        ref_by[rule] = 0;
      end
    end else if (cmd.opcode == CMD_STATS_READ && rule < RULE_IDS) begin
      stats_ref(rule);
      cpl.status = ST_OK;
      cpl.data0  = ref_pk[rule];
      cpl.data1  = ref_by[rule];
      if (cmd.clear) begin
        ref_pk[rule] = 0;
        ref_by[rule] = 0;
      end
    end else begin
      cpl.status = ST_BAD_ARG;
    end
    return cpl;
  endfunction

  // queues the doorbell; the model expects the command before it can run
  function automatic void q_doorbell();
    inv_cmd_t cmd;
    cmd = cmd_of(staging);
    doorbells++;
    if (goes_to_lookup(cmd)) lk_expect.push_back(cmd);
    cpl_expect.push_back(expected_cpl(cmd));
    q_write(REG_DOORBELL, $urandom);
  endfunction

  function automatic void q_doorbell_refused();
    q_write_resp(REG_DOORBELL, $urandom, 2'b10);
  endfunction

  function automatic void q_completion_reads();
    q_store(REG_CPL_HEAD);
    q_store(REG_CPL_DATA0_L);
    q_store(REG_CPL_DATA0_H);
    q_store(REG_CPL_DATA1_L);
    q_store(REG_CPL_DATA1_H);
  endfunction

  function automatic void check_completion();
    inv_cpl_t want;
    if (results.size() != 5) begin
      fail("completion reads missing");
      return;
    end
    if (!results[0][0]) begin
      fail("completion queue empty when a completion was expected");
      return;
    end
    if (cpl_expect.size() == 0) begin
      fail("completion that was not expected");
      return;
    end
    want = cpl_expect.pop_front();
    check_eq(64'(results[0]), 64'({want.tag, 4'd0, want.status, want.opcode, 4'd1}), "CPL_HEAD");
    check_eq({results[2], results[1]}, want.data0, "completion data0");
    check_eq({results[4], results[3]}, want.data1, "completion data1");
  endfunction

  // reads the head, checks it against the model and pops it
  task automatic pop_completion();
    results.delete();
    q_completion_reads();
    q_write(REG_CPL_POP, $urandom);
    wait_ops();
    check_completion();
  endtask

  // pops until every expected completion has come
  task automatic drain_completions(input int unsigned timeout);
    int unsigned left;
    left = timeout;
    while (cpl_expect.size() != 0 && left != 0) begin
      results.delete();
      q_store(REG_STATUS);
      wait_ops();
      if (results[0][12:8] != 0) begin
        pop_completion();
      end else begin
        run_cycles(4);
        left--;
      end
    end
    check(cpl_expect.size() == 0, $sformatf("%0d completions missing", cpl_expect.size()));
  endtask

  function automatic void q_pop_event();
    inv_evt_t want;
    if (evt_expect.size() == 0) begin
      fail("event pop with no event expected");
      return;
    end
    want = evt_expect.pop_front();
    q_read(REG_EVT_HEAD, {24'd0, want.kind, 4'd1});
    q_read(REG_EVT_RULE, 32'(want.rule_id));
    q_read(REG_EVT_INFO, want.info);
    q_write(REG_EVT_POP, $urandom);
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  function automatic void q_reset_values(input bit lookup);
    q_read(REG_ID, ID_READ);
    q_read(REG_CONFIG, config_value(lookup));
    q_read(REG_STATUS, {31'd0, tables_ready});
    q_read(REG_IRQ_STATUS, 32'h0);
    q_read(REG_IRQ_ENABLE, 32'h0);
    q_read(REG_ERROR, 32'h0);
    q_read(REG_DB_REFUSED, 32'h0);
    q_read(REG_AGE_TICK, 32'h0);
    q_read(REG_RESERVE, 32'h3);
    q_read(REG_MISS_CFG, 32'h0100_0100);
    q_read(REG_TOKEN_CFG0, 32'h0008_0010);
    q_read(REG_TOKEN_CFG1, 32'h0008_0010);
    q_read(REG_EVT_DROPS, 32'h0);
    q_read(REG_CMD_CTRL, 32'h0);
    q_read(REG_CMD_RULE, 32'h0);
    q_read(REG_CMD_PRIO, 32'h0);
    q_read(REG_CMD_SLOT, 32'h0);
    q_read(REG_CMD_PROF, 32'h0);
    q_read(REG_CMD_SEED, 32'h0);
    q_read(REG_DOORBELL, 32'h0);
    for (int idx = 0; idx < STAGE_KEY_WORDS; idx++) begin
      q_read(REG_CMD_KEY0 + 12'(4 * idx), 32'h0);
      q_read(REG_CMD_MASK0 + 12'(4 * idx), 32'h0);
    end
    for (int idx = 0; idx < STAGE_ACT_WORDS; idx++) q_read(REG_CMD_ACT0 + 12'(4 * idx), 32'h0);
    for (int idx = 0; idx < 6; idx++) q_read(REG_CPL_HEAD + 12'(4 * idx), 32'h0);
    for (int idx = 0; idx < 4; idx++) q_read(REG_EVT_HEAD + 12'(4 * idx), 32'h0);
    for (int block = 0; block < (lookup ? 1 : 2); block++) begin
      for (int idx = 0; idx < 16; idx++) begin
        q_read(REG_CNT_BASE + 12'(64 * block + 4 * idx), 32'h0);
      end
    end
  endfunction

  function automatic void check_cfg_reset();
    check_eq(64'(dut.cfg.reserve), 64'd3, "cfg reserve");
    check_eq(64'(dut.cfg.age_tick), 64'd0, "cfg age_tick");
    check_eq(64'(dut.cfg.miss_to_queue), 64'b11, "cfg miss_to_queue");
    check_eq(64'(dut.cfg.miss_queue), 64'd0, "cfg miss_queue");
    check_eq(64'(dut.cfg.token_period[0]), 64'd16, "cfg token_period0");
    check_eq(64'(dut.cfg.token_period[1]), 64'd16, "cfg token_period1");
    check_eq(64'(dut.cfg.token_burst[0]), 64'd8, "cfg token_burst0");
    check_eq(64'(dut.cfg.token_burst[1]), 64'd8, "cfg token_burst1");
    check(!dut.irq, "irq after reset");
  endfunction

  function automatic void q_unmapped(input bit lookup);
    logic [11:0] addrs[$];
    addrs = '{
        12'h034,
        12'h038,
        12'h03C,
        12'h05C,
        12'h060,
        12'h07C,
        12'h080,
        12'h09C,
        12'h0D8,
        12'h0DC,
        12'h0F0,
        12'h0F4,
        12'h0F8,
        12'h0FC,
        12'h180,
        12'h1C0,
        12'h1FC,
        12'h300,
        12'h3FC,
        12'h500,
        12'h7FC,
        12'hC00,
        12'hFFC
    };
    if (lookup) begin
      addrs.push_back(12'h280);
      addrs.push_back(12'h2BC);
      addrs.push_back(12'h400);
      addrs.push_back(12'hBFC);
      addrs.push_back(12'h140);
      addrs.push_back(12'h15C);
      addrs.push_back(12'h178);
    end
    foreach (addrs[idx]) begin
      q_read_resp(addrs[idx], 32'h0, 2'b10);
      q_write_resp(addrs[idx], $urandom, 2'b10);
    end
  endfunction

  // a read and a write of the graph window get the graph's answers
  localparam logic [11:0] GRAPH_EDGES[5] = '{12'h280, 12'h2FC, 12'h4FC, 12'h800, 12'hBFC};

  function automatic void q_graph_access(input logic [11:0] addr);
    logic [31:0] data;
    data = $urandom;
    if (graph_rd_error_of(addr)) q_read_resp(addr, 32'h0, 2'b10);
    else q_read(addr, graph_rd_data_of(addr));
    q_write_resp(addr, data, graph_wr_error_of(addr, data) ? 2'b10 : 2'b00);
  endfunction

  // every offset of the address space: mapped ones answer OKAY, unmapped
  // ones SLVERR with read data 0, and a write to them is refused
  function automatic void q_map_sweep(input bit lookup);
    for (int unsigned addr = 0; addr < 4096; addr += 4) begin
      if (in_graph_window(12'(addr)) && !lookup) begin
        q_graph_access(12'(addr));
      end else if (mapped(12'(addr), lookup)) begin
        ops.push_back('{write: 1'b0, addr: 12'(addr), data: '0, resp: 2'b00, check_data: 1'b0,
                      store: 1'b0});
      end else begin
        q_read_resp(12'(addr), 32'h0, 2'b10);
        q_write_resp(12'(addr), $urandom, 2'b10);
      end
    end
  endfunction

  task automatic test_reg_reset();
    for (int sel = 0; sel < 2; sel++) begin
      lookup_sel = (sel == 1);
      check_cfg_reset();
      q_reset_values(lookup_sel);
      wait_ops();
      q_unmapped(lookup_sel);
      q_map_sweep(lookup_sel);
      // an unmapped write changes nothing
      q_reset_values(lookup_sel);
      wait_ops();
      check_cfg_reset();
    end
    lookup_sel   = 1'b0;
    tables_ready = 1'b1;
    run_cycles(2);
    q_read(REG_STATUS, 32'h1);
    wait_ops();
  endtask

  // read-write registers keep what was written, less reserved bits; writes
  // to read-only registers are ignored
  task automatic test_reg_rw();
    logic [31:0] value[6];
    for (int round = 0; round < 4; round++) begin
      foreach (value[idx]) value[idx] = $urandom;
      q_write(REG_IRQ_ENABLE, value[0]);
      q_write(REG_AGE_TICK, value[1]);
      q_write(REG_RESERVE, value[2]);
      q_write(REG_MISS_CFG, value[3]);
      q_write(REG_TOKEN_CFG0, value[4]);
      q_write(REG_TOKEN_CFG1, value[5]);
      // the graph cause of the nic is bit 3
      q_read(REG_IRQ_ENABLE, value[0] & 32'hF);
      q_read(REG_AGE_TICK, value[1]);
      q_read(REG_RESERVE, value[2] & 32'hF);
      q_read(REG_MISS_CFG, value[3] & 32'h01FF_01FF);
      q_read(REG_TOKEN_CFG0, value[4] & 32'h000F_FFFF);
      q_read(REG_TOKEN_CFG1, value[5] & 32'h000F_FFFF);
      wait_ops();
      check_eq(64'(dut.cfg.age_tick), 64'(value[1]), "cfg age_tick");
      check_eq(64'(dut.cfg.reserve), 64'(value[2][3:0]), "cfg reserve");
      check_eq(64'(dut.cfg.miss_queue[0]), 64'(value[3][7:0]), "cfg miss_queue0");
      check_eq(64'(dut.cfg.miss_queue[1]), 64'(value[3][23:16]), "cfg miss_queue1");
      check_eq(64'(dut.cfg.miss_to_queue), 64'({value[3][24], value[3][8]}), "cfg miss_to_queue");
      check_eq(64'(dut.cfg.token_period[0]), 64'(value[4][15:0]), "cfg token_period0");
      check_eq(64'(dut.cfg.token_burst[0]), 64'(value[4][19:16]), "cfg token_burst0");
      check_eq(64'(dut.cfg.token_period[1]), 64'(value[5][15:0]), "cfg token_period1");
      check_eq(64'(dut.cfg.token_burst[1]), 64'(value[5][19:16]), "cfg token_burst1");
    end
    // read-only registers ignore writes and answer OKAY
    q_write(REG_ID, $urandom);
    q_write(REG_CONFIG, $urandom);
    q_write(REG_STATUS, $urandom);
    q_write(REG_IRQ_STATUS, $urandom);
    q_write(REG_DB_REFUSED, $urandom);
    q_write(REG_EVT_DROPS, $urandom);
    q_write(REG_CPL_HEAD, $urandom);
    q_write(REG_CPL_DATA1_H, $urandom);
    q_write(REG_EVT_RULE, $urandom);
    q_write(REG_CNT_BASE + 12'h8, $urandom);
    q_write(REG_CNT_BASE + 12'h78, $urandom);
    q_read(REG_ID, ID_READ);
    q_read(REG_CONFIG, config_value(1'b0));
    q_read(REG_DB_REFUSED, 32'h0);
    q_read(REG_EVT_DROPS, 32'h0);
    q_read(REG_CPL_HEAD, 32'h0);
    q_read(REG_CNT_BASE + 12'h8, 32'h0);
    q_read(REG_CNT_BASE + 12'h78, 32'h0);
    // staging registers read back what was written, reserved bits as 0
    stage_random(CMD_EXACT_INSERT, $urandom_range(RULE_IDS - 1));
    q_read(REG_CMD_CTRL, staging.ctrl);
    q_read(REG_CMD_RULE, staging.rule & RULE_FIELDS);
    q_read(REG_CMD_PRIO, staging.prio);
    q_read(REG_CMD_SLOT, staging.slot);
    q_read(REG_CMD_PROF, staging.prof);
    q_read(REG_CMD_SEED, staging.seed);
    for (int idx = 0; idx < STAGE_KEY_WORDS; idx++) begin
      q_read(REG_CMD_KEY0 + 12'(4 * idx), staging.key[idx]);
      q_read(REG_CMD_MASK0 + 12'(4 * idx), staging.mask[idx]);
    end
    for (int idx = 0; idx < STAGE_ACT_WORDS; idx++) begin
      q_read(REG_CMD_ACT0 + 12'(4 * idx), staging.act[idx]);
    end
    wait_ops();
  endtask

  // staged commands reach the lookup port field by field; staging survives
  task automatic test_staging_doorbell();
    logic [7:0] prefixes[8] = '{8'd0, 8'd1, 8'd32, 8'd120, 8'd127, 8'd128, 8'd129, 8'd255};
    tables_ready = 1'b1;
    for (int round = 0; round < 56; round++) begin
      inv_opcode_e opcode;
      opcode = inv_opcode_e'(1 + (round % 7));
      stage_random(opcode, $urandom_range(RULE_IDS - 1));
      // prefix lengths at the edges of 0 to 128 and above, which the unit
      // passes on whole for the lookup side to check
      if (opcode == CMD_PROFILE_SET) begin
        staging.prof[23:16] = prefixes[(round/7)%8];
        staging.prof[31:24] = prefixes[(round/7+3)%8];
        q_write(REG_CMD_PROF, staging.prof);
      end
      q_doorbell();
      // the staging registers keep their values after a doorbell
      q_read(REG_CMD_CTRL, staging.ctrl);
      q_read(REG_CMD_PROF, staging.prof);
      q_read(REG_CMD_KEY0 + 12'h1C, staging.key[7]);
      q_read(REG_CMD_KEY0 + 12'h3C, staging.key[15]);
      q_read(REG_CMD_MASK0, staging.mask[0]);
      q_read(REG_CMD_MASK0 + 12'h20, staging.mask[8]);
      q_read(REG_CMD_ACT0 + 12'h1C, staging.act[7]);
      // the same staging rung twice queues the same command twice
      if (round % 4 == 0) q_doorbell();
      wait_ops();
      drain_completions(200);
    end
    check(lk_expect.size() == 0, "a staged command never reached the lookup port");
  endtask

  // eight commands wait, the ninth doorbell is refused; the executing one
  // does not count
  task automatic test_fifo_full();
    tables_ready = 1'b0;
    lk_allow     = 0;
    q_write(REG_IRQ_ENABLE, 32'h4);
    stage_random(CMD_EXACT_MODIFY, 5);
    for (int idx = 0; idx < 8; idx++) begin
      stage_small(CMD_EXACT_MODIFY, idx, 16'(100 + idx), 16'h00F0, 1'b0);
      q_doorbell();
    end
    q_read(REG_STATUS, 32'h6);
    stage_small(CMD_EXACT_MODIFY, 9, 16'd999, 16'h00F0, 1'b0);
    q_doorbell_refused();
    q_read(REG_ERROR, 32'h1);
    q_read(REG_DB_REFUSED, 32'h1);
    q_read(REG_IRQ_STATUS, 32'h4);
    wait_ops();
    run_cycles(3);
    check(dut.irq, "error interrupt");
    check(lk_commands == 0, "command ran before tables ready");

    // clear the error; a one written to a clear bit does nothing
    q_write(REG_ERROR, 32'h3);
    q_read(REG_ERROR, 32'h0);
    wait_ops();
    run_cycles(3);
    check(!dut.irq, "error interrupt after clear");

    // hold the lookup completion: one executes, eight more can wait
    tables_ready = 1'b1;
    while (lk_commands == 0) step();
    q_read(REG_STATUS, 32'h5);
    stage_small(CMD_EXACT_MODIFY, 10, 16'd200, 16'h00F0, 1'b0);
    q_doorbell();
    q_read(REG_STATUS, 32'h7);
    q_doorbell_refused();
    q_read(REG_DB_REFUSED, 32'h2);
    q_read(REG_ERROR, 32'h1);
    wait_ops();
    lk_allow = -1;
    drain_completions(400);
    q_read(REG_STATUS, 32'h1);
    wait_ops();
    check_eq(64'(lk_commands), 64'd9, "commands executed");
  endtask

  // random commands, responders and pops; completions in doorbell order
  task automatic test_inorder_cpl(input int unsigned count);
    tables_ready      = 1'b1;
    lk_ready_percent  = 60;
    st_ready_percent  = 60;
    age_ready_percent = 60;
    ready_percent     = 70;
    stage_random(CMD_NOP, 0);
    for (int idx = 0; idx < count; idx++) begin
      int unsigned roll;
      int unsigned opcode;
      int unsigned rule;
      roll = $urandom_range(99);
      if (roll < 25) opcode = 8;
      else if (roll < 28) opcode = 0;
      else if (roll < 32) opcode = $urandom_range(15, 9);
      else opcode = $urandom_range(7, 1);
      rule = ($urandom_range(9) == 0) ? $urandom_range(RULE_IDS + 100, RULE_IDS) :
          $urandom_range(7);
      stage_small(inv_opcode_e'(opcode), rule, 16'($urandom), 16'($urandom), $urandom_range(1
                  ) == 1);
      // now and then another action kind, the reserved one included
      if ($urandom_range(7) == 0) begin
        staging.act[7][9:8] = 2'($urandom_range(3));
        q_write(REG_CMD_ACT0 + 12'h1C, staging.act[7]);
      end
      if ($urandom_range(3) == 0) begin
        int unsigned word_idx;
        word_idx = $urandom_range(STAGE_KEY_WORDS - 1);
        staging.key[word_idx] = $urandom;
        q_write(REG_CMD_KEY0 + 12'(4 * word_idx), staging.key[word_idx]);
      end
      q_doorbell();
      wait_ops();
      // pop now and then, so the queue also fills up at times
      if ($urandom_range(2) == 0) drain_completions(400);
    end
    drain_completions(2000);
    check(lk_expect.size() == 0, "commands missing at the lookup port");
    $display("tb_ctrl: %0d commands, %0d counter reads", doorbells, st_reads);
  endtask

  // a full completion queue holds commands back; heads read without a pop
  task automatic test_queue_heads();
    tables_ready     = 1'b1;
    lk_ready_percent = 100;
    stage_random(CMD_NOP, 0);
    for (int idx = 0; idx < 24; idx++) begin
      stage_small(CMD_STATS_READ, idx % 5, 16'(idx), 16'h0, 1'b0);
      q_doorbell();
    end
    wait_ops();
    run_cycles(200);
    q_read(REG_STATUS, 32'h0000_1007);
    q_read(REG_CPL_HEAD, {16'd0, 4'd0, 4'(ST_OK), 4'(CMD_STATS_READ), 4'd1});
    q_read(REG_CPL_HEAD, {16'd0, 4'd0, 4'(ST_OK), 4'(CMD_STATS_READ), 4'd1});
    wait_ops();
    check_eq(64'(st_reads), 64'd16, "commands started with the queue full");
    // one pop lets exactly one more command start
    pop_completion();
    run_cycles(100);
    check_eq(64'(st_reads), 64'd17, "commands started after one pop");
    drain_completions(2000);
    q_read(REG_CPL_HEAD, 32'h0);
    q_read(REG_CPL_DATA0_L, 32'h0);
    q_read(REG_CPL_DATA1_H, 32'h0);
    // a pop of an empty queue has no effect
    q_write(REG_CPL_POP, 32'h0);
    q_read(REG_STATUS, 32'h1);
    wait_ops();

    // events: the queue takes 16, the rest are refused and counted
    for (int idx = 0; idx < 20; idx++) begin
      inv_evt_t evt;
      evt.kind    = EVT_EXPIRY;
      evt.rule_id = RULE_ID_W'($urandom_range(RULE_IDS - 1));
      evt.info    = 32'h0;
      evt_offer.push_back(evt);
    end
    while (evt_offer.size() != 0) step();
    run_cycles(2);
    check_eq(64'(evt_taken), 64'd16, "events taken");
    q_read(REG_STATUS, 32'h0010_0001);
    q_read(REG_EVT_DROPS, 32'd4);
    q_read(REG_ERROR, 32'h2);
    q_read(REG_EVT_HEAD, {24'd0, 4'(EVT_EXPIRY), 4'd1});
    while (evt_expect.size() != 0) q_pop_event();
    q_read(REG_EVT_HEAD, 32'h0);
    q_read(REG_EVT_RULE, 32'h0);
    q_write(REG_EVT_POP, 32'h0);
    q_read(REG_STATUS, 32'h1);
    q_write(REG_ERROR, 32'h2);
    q_read(REG_ERROR, 32'h0);
    wait_ops();
  endtask

  // interrupt causes, enables and a completion racing with the service
  task automatic test_irq();
    tables_ready     = 1'b1;
    lk_ready_percent = 100;
    stage_random(CMD_STATS_READ, 3);
    stage_small(CMD_STATS_READ, 3, 16'h11, 16'h0, 1'b0);
    q_doorbell();
    wait_ops();
    run_cycles(60);
    q_read(REG_IRQ_STATUS, 32'h1);
    wait_ops();
    check(!dut.irq, "irq with every cause disabled");
    q_write(REG_IRQ_ENABLE, 32'h1);
    wait_ops();
    run_cycles(2);
    check(dut.irq, "irq within two cycles of the enable");
    // writing IRQ_STATUS clears nothing
    q_write(REG_IRQ_STATUS, 32'h7);
    wait_ops();
    run_cycles(2);
    check(dut.irq, "irq after a write to IRQ_STATUS");
    pop_completion();
    run_cycles(2);
    check(!dut.irq, "irq after the last pop");

    // irq_level_race: a completion lands between the drain and the IRQ
    // write of the service routine
    lk_allow = 0;
    stage_small(CMD_EXACT_MODIFY, 4, 16'h22, 16'h00F0, 1'b0);
    q_doorbell();
    stage_small(CMD_STATS_READ, 4, 16'h33, 16'h0, 1'b1);
    q_doorbell();
    wait_ops();
    while (lk_commands == 0) step();
    run_cycles(10);
    q_read(REG_CPL_HEAD, 32'h0);
    wait_ops();
    lk_allow = -1;
    while (!dut.irq) step();
    pop_completion();
    while (cpl_expect.size() != 0 && !dut.irq) step();
    q_write(REG_IRQ_STATUS, 32'h1);
    wait_ops();
    run_cycles(2);
    check(dut.irq, "irq lost by a completion during the service");
    q_read(REG_IRQ_STATUS, 32'h1);
    wait_ops();
    drain_completions(200);
    run_cycles(2);
    check(!dut.irq, "irq after the drain");

    // a completion pushed at the very edge that pops the last one
    lk_allow = 0;
    stage_small(CMD_EXACT_MODIFY, 5, 16'h44, 16'h00F0, 1'b0);
    q_doorbell();
    stage_small(CMD_EXACT_MODIFY, 6, 16'h55, 16'h00F0, 1'b0);
    q_doorbell();
    wait_ops();
    while (lk_commands < 2) step();
    lk_allow = 1;
    while (!dut.irq) step();
    while (lk_commands < 3 || lk_state != LK_DELAY || lk_delay != 0) step();
    results.delete();
    q_completion_reads();
    q_write(REG_CPL_POP, $urandom);
    // both halves of the POP write are in: it acts at the next edge, and so
    // does the completion released now
    while (!write_in(REG_CPL_POP)) step();
    lk_allow = 1;
    wait_ops();
    check_completion();
    run_cycles(3);
    check(dut.irq, "irq lost by a completion in the cycle of a pop");
    q_read(REG_STATUS, 32'h0000_0101);
    wait_ops();
    drain_completions(200);
    lk_allow = -1;

    // events and errors
    q_write(REG_IRQ_ENABLE, 32'h6);
    wait_ops();
    evt_offer.push_back('{kind: EVT_EXPIRY, rule_id: 18'd9, info: 32'h0});
    run_cycles(4);
    check(dut.irq, "event interrupt");
    q_read(REG_IRQ_STATUS, 32'h2);
    q_pop_event();
    wait_ops();
    run_cycles(2);
    check(!dut.irq, "event interrupt after the pop");

    // an error set in the cycle of its clear stays set
    for (int idx = 0; idx < 16; idx++) begin
      evt_offer.push_back('{kind: EVT_EXPIRY, rule_id: 18'(idx), info: 32'h0});
    end
    while (evt_offer.size() != 0) step();
    q_read(REG_ERROR, 32'h0);
    q_write(REG_ERROR, 32'h2);
    // one refused offer, in the cycle in which the clear acts
    while (!write_in(REG_ERROR)) step();
    evt_offer.push_back('{kind: EVT_EXPIRY, rule_id: 18'd1, info: 32'h0});
    wait_ops();
    run_cycles(4);
    q_read(REG_ERROR, 32'h2);
    q_read(REG_EVT_DROPS, 32'd1);
    wait_ops();
    check(dut.irq, "error interrupt after a clear that met a new error");
    q_write(REG_ERROR, 32'h2);
    q_read(REG_ERROR, 32'h0);
    while (evt_expect.size() != 0) q_pop_event();
    wait_ops();
    run_cycles(2);
    check(!dut.irq, "irq after every cause cleared");
  endtask

  task automatic test_counters();
    for (int sel = 0; sel < 2; sel++) begin
      lookup_sel = (sel == 1);
      foreach (cnt_model[port, idx]) cnt_model[port][idx] = 0;
      cnt_on = 1'b1;
      run_cycles(3000);
      cnt_on = 1'b0;
      run_cycles(4);
      for (int port = 0; port < (lookup_sel ? 1 : 2); port++) begin
        for (int idx = 0; idx < 16; idx++) begin
          q_read(REG_CNT_BASE + 12'(64 * port + 4 * idx), 32'(cnt_model[port][idx]));
        end
      end
      wait_ops();
    end
    lookup_sel = 1'b0;
  endtask

  // reset with commands queued and executing and accesses in flight
  task automatic test_reset_mid();
    tables_ready      = 1'b1;
    lk_ready_percent  = 50;
    st_ready_percent  = 50;
    age_ready_percent = 50;
    stage_random(CMD_EXACT_INSERT, 2);
    q_write(REG_IRQ_ENABLE, 32'h7);
    q_write(REG_AGE_TICK, 32'h1234);
    for (int idx = 0; idx < 6; idx++) begin
      stage_small(inv_opcode_e'((idx % 2 == 0) ? CMD_EXACT_INSERT : CMD_STATS_READ), idx, 16'(idx),
                  16'h00F0, 1'b0);
      q_doorbell();
    end
    wait_ops();
    cnt_on = 1'b1;
    run_cycles(30);
    // a write in flight when reset comes
    q_write(REG_CMD_SEED, 32'h1234_5678);
    step();
    rst_n           = 1'b0;
    in_reset_checks = 1'b1;
    // the testbench units reset with the block
    cnt_on          = 1'b0;
    op_busy         = 1'b0;
    ops.delete();
    lk_state = LK_IDLE;
    lk_allow = -1;
    st_busy  = 1'b0;
    age_busy = 1'b0;
    lk_expect.delete();
    cpl_expect.delete();
    evt_offer.delete();
    evt_expect.delete();
    foreach (cnt_model[port, idx]) cnt_model[port][idx] = 0;
    ref_pk.delete();
    ref_by.delete();
    st_pk.delete();
    st_by.delete();
    run_cycles(5);
    // a read offered in the first cycle after reset waits and completes
    q_read(REG_ID, ID_READ);
    release_reset = 1'b1;
    step();
    in_reset_checks = 1'b0;
    wait_ops();
    check_cfg_reset();
    q_reset_values(1'b0);
    // commands work again, none of the lost ones completes
    stage_random(CMD_STATS_READ, 7);
    q_doorbell();
    wait_ops();
    drain_completions(200);
    run_cycles(50);
    q_read(REG_STATUS, 32'h1);
    q_read(REG_CPL_HEAD, 32'h0);
    wait_ops();
  endtask

  // every rule-op kind, with slow and fast responders
  task automatic test_rule_op_join();
    tables_ready = 1'b1;
    stage_random(CMD_NOP, 0);
    for (int round = 0; round < 60; round++) begin
      inv_opcode_e opcode;
      lk_ready_percent = $urandom_range(100, 10);
      st_ready_percent = $urandom_range(100, 5);
      age_ready_percent = $urandom_range(100, 5);
      opcode = inv_opcode_e'($urandom_range(6, 1));
      stage_small(opcode, $urandom_range(RULE_IDS - 1), 16'(round), 16'h00F0, 1'b0);
      q_doorbell();
      if (round % 3 == 0) begin
        stage_small(CMD_STATS_READ, $urandom_range(RULE_IDS - 1), 16'(round + 1000), 16'h0,
                    $urandom_range(1) == 1);
        q_doorbell();
      end
      wait_ops();
      drain_completions(400);
    end
  endtask

  // every action-writing command with an action of kind 3 completes BAD_ARG
  // and reaches no unit; other commands are not affected by the kind
  task automatic test_reserved_kind();
    int unsigned lookups;
    int unsigned refused;
    int unsigned sent;
    tables_ready      = 1'b1;
    lk_ready_percent  = 70;
    st_ready_percent  = 70;
    age_ready_percent = 70;
    stage_random(CMD_NOP, 0);
    lookups = lk_commands;
    refused = 0;
    sent    = 0;
    for (int round = 0; round < 64; round++) begin
      inv_opcode_e opcode;
      logic [1:0] kind;
      opcode = inv_opcode_e'(1 + (round % 8));
      kind = (round % 3 == 0) ? 2'($urandom_range(2)) : 2'd3;
      // kind is action bits 233:232, bits 9:8 of ACT7
      staging.act[7] = {staging.act[7][31:10], kind, staging.act[7][7:0]};
      q_write(REG_CMD_ACT0 + 12'h1C, staging.act[7]);
      // a valid status from the lookup responder, so only the kind refuses
      stage_small(opcode, $urandom_range(RULE_IDS - 1), 16'(round), 16'h00F0, 1'b0);
      q_doorbell();
      if (opcode inside {CMD_EXACT_INSERT, CMD_EXACT_MODIFY, CMD_TCAM_WRITE, CMD_TCAM_MODIFY}
          && kind == 2'd3) begin
        refused++;
        check(cpl_expect[$].status == ST_BAD_ARG, "test setup: reserved kind expects BAD_ARG");
      end else if (opcode != CMD_STATS_READ) begin
        sent++;
      end
      if (round % 4 == 3) begin
        wait_ops();
        drain_completions(400);
      end
    end
    wait_ops();
    drain_completions(2000);
    check(lk_expect.size() == 0, "commands missing at the lookup port");
    check_eq(64'(lk_commands - lookups), 64'(sent), "commands that reached the lookup port");
    check(refused >= 16, "enough refused commands");
  endtask

  // each TOKEN_CFGn write gives one strobe with the new value, also when
  // the value repeats; no other write gives one
  task automatic test_token_write();
    int unsigned writes[NUM_PORTS];
    logic [31:0] value;
    for (int sel = 0; sel < 2; sel++) begin
      lookup_sel = (sel == 1);
      foreach (writes[port]) begin
        writes[port]       = 0;
        token_pulses[port] = 0;
      end
      for (int round = 0; round < 40; round++) begin
        int unsigned port;
        port  = $urandom_range(NUM_PORTS - 1);
        // repeats of the last value are common
        value = ($urandom_range(2) == 0) ? $urandom : 32'(token_value[port]);
        if (round < 2) value = 32'h0008_0010;
        q_write((port == 0) ? REG_TOKEN_CFG0 : REG_TOKEN_CFG1, value);
        writes[port]++;
        // other registers, including a write-only one, give no strobe
        if ($urandom_range(2) == 0) q_write(REG_MISS_CFG, $urandom);
        if ($urandom_range(3) == 0) q_write(REG_ERROR, 32'h0);
        if ($urandom_range(3) == 0) q_read(REG_TOKEN_CFG0 + 12'(4 * port), value & 32'h000F_FFFF);
        wait_ops();
        run_cycles(2);
        check_eq(64'(token_pulses[port]), 64'(writes[port]), $sformatf("TOKEN_CFG%0d strobes", port
                 ));
        check_eq(64'(token_pulses[1-port]), 64'(writes[1-port]), $sformatf(
                 "TOKEN_CFG%0d strobes", 1 - port));
        check_eq(64'(token_value[port]), 64'(value[19:0]), "value with the strobe");
      end
      // back-to-back writes of the same value
      for (int idx = 0; idx < 4; idx++) q_write(REG_TOKEN_CFG1, value);
      writes[1] += 4;
      wait_ops();
      run_cycles(2);
      check_eq(64'(token_pulses[1]), 64'(writes[1]), "TOKEN_CFG1 strobes, repeated writes");
    end
    lookup_sel = 1'b0;
  endtask

  // the nic forwards the graph window and its interrupt cause, the lookup
  // variant has neither
  task automatic test_graph_window();
    for (int sel = 0; sel < 2; sel++) begin
      int unsigned forwards;
      lookup_sel          = (sel == 1);
      graph_forwards      = 0;
      graph_window_writes = 0;
      for (int round = 0; round < 300; round++) begin
        logic [11:0] addr;
        addr = 12'($urandom_range(12'hC7F, 12'h260)) & 12'hFFC;
        if (in_graph_window(addr) && !lookup_sel) begin
          q_graph_access(addr);
        end else if (in_graph_window(addr)) begin
          q_read_resp(addr, 32'h0, 2'b10);
          q_write_resp(addr, $urandom, 2'b10);
        end
        // the registers next to the window keep their own answers
        if (round % 10 == 0) q_read(REG_CMD_MASK0 + 12'h3C, 32'h0);
      end
      // the first and last offset of each range
      foreach (GRAPH_EDGES[idx]) begin
        if (!lookup_sel) begin
          q_graph_access(GRAPH_EDGES[idx]);
        end else begin
          q_read_resp(GRAPH_EDGES[idx], 32'h0, 2'b10);
          q_write_resp(GRAPH_EDGES[idx], $urandom, 2'b10);
        end
      end
      wait_ops();
      forwards = graph_forwards;
      check_eq(64'(forwards), 64'(graph_window_writes), "graph writes forwarded");
      check(lookup_sel ? forwards == 0 : forwards > 100, "graph writes seen");

      // graph interrupt cause, IRQ_STATUS bit 3
      graph_irq = 1'b1;
      run_cycles(2);
      q_read(REG_IRQ_STATUS, lookup_sel ? 32'h0 : 32'h8);
      q_write(REG_IRQ_ENABLE, 32'hF);
      q_read(REG_IRQ_ENABLE, lookup_sel ? 32'h7 : 32'hF);
      wait_ops();
      run_cycles(2);
      check(dut.irq == !lookup_sel, "graph interrupt");
      q_write(REG_IRQ_ENABLE, 32'h7);
      wait_ops();
      run_cycles(2);
      check(!dut.irq, "graph interrupt disabled");
      q_write(REG_IRQ_ENABLE, 32'h8);
      wait_ops();
      graph_irq = 1'b0;
      run_cycles(2);
      check(!dut.irq, "graph interrupt after the cause fell");
      q_read(REG_IRQ_STATUS, 32'h0);
      q_write(REG_IRQ_ENABLE, 32'h0);
      wait_ops();
    end
    lookup_sel = 1'b0;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "reg_reset";
    $display("tb_ctrl: test %s, %0d rule IDs", test, RULE_IDS);

    lookup_sel          = 1'b0;
    tables_ready        = 1'b0;
    op_busy             = 1'b0;
    ready_percent       = 80;
    lk_state            = LK_IDLE;
    lk_ready_percent    = 80;
    lk_allow            = -1;
    lk_commands         = 0;
    lk_cpl              = '0;
    lk_rule_op          = '0;
    st_ready_percent    = 80;
    st_busy             = 1'b0;
    st_reads            = 0;
    age_ready_percent   = 80;
    age_busy            = 1'b0;
    evt_offered         = 0;
    evt_taken           = 0;
    evt_refused         = 0;
    cnt_on              = 1'b0;
    graph_irq           = 1'b0;
    graph_forwards      = 0;
    graph_window_writes = 0;
    doorbells           = 0;
    checks              = 0;
    errors              = 0;
    cycle               = 0;
    release_reset       = 1'b0;
    in_reset_checks     = 1'b1;
    foreach (cnt_model[port, idx]) cnt_model[port][idx] = 0;
    foreach (token_pulses[port]) begin
      token_pulses[port] = 0;
      token_value[port]  = 20'h8_0010;
    end

    // a register read is offered during reset and waits for it to end
    q_read(REG_ID, ID_READ);
    repeat (4) @(negedge clk);
    release_reset = 1'b1;
    step();
    in_reset_checks = 1'b0;

    case (test)
      "reg_reset":        test_reg_reset();
      "reg_rw":           test_reg_rw();
      "staging_doorbell": test_staging_doorbell();
      "fifo_full":        test_fifo_full();
      "inorder_cpl":      test_inorder_cpl(300);
      "queue_heads":      test_queue_heads();
      "irq":              test_irq();
      "counters":         test_counters();
      "reset_mid":        test_reset_mid();
      "rule_op_join":     test_rule_op_join();
      "reserved_kind":    test_reserved_kind();
      "token_write":      test_token_write();
      "graph_window":     test_graph_window();
      default:            fail($sformatf("unknown test %s", test));
    endcase
    wait_ops();
    run_cycles(10);
    check(lk_state == LK_IDLE, "lookup responder left busy");

    report_verdict(checks, errors);
  end

endmodule
