// =============================================================================
// tb_fce_nic.sv : top-level testbench of the nic variant
// =============================================================================

module tb_fce_nic #(
    parameter int unsigned NUM_BANKS       = 4,
    parameter int unsigned BANK_ENTRIES    = 8192,
    parameter int unsigned TCAM_ENTRIES    = 512,
    parameter int unsigned TCAM_SLICE_BITS = 8
);

  import inv_pkg::*;
  import inv_reg_pkg::*;
  import inv_model_pkg::*;

  localparam int unsigned RULE_IDS = NUM_BANKS * BANK_ENTRIES + TCAM_ENTRIES;
  localparam int unsigned NUM_COUNTERS = 16;
  // a frame is looked up no later than LOOKUP_LAST cycles after its first
  // rx beat
  localparam int unsigned LOOKUP_LAST = 18;
  localparam int unsigned PASS_LATENCY = 48;
  // frames whose beats arrive within W_CT cycles are cut through
  localparam int unsigned CUT_SPAN = 34;
  // a classified frame completes in cycle max(first + HEAD_COMPLETION,
  // last + TAIL_COMPLETION) of its rx beats
  localparam int unsigned HEAD_COMPLETION = 38;
  localparam int unsigned TAIL_COMPLETION = 4;
  localparam int unsigned BYTES_LIMIT = 9280;
  // STATS_READ posts its completion within STATS_READ_BOUND cycles of its
  // doorbell response, irq_o follows within IRQ_DELAY cycles, and a pass of
  // the aging scan ends within AGE_PASS_FACTOR x RULE_IDS cycles of its tick
  localparam int unsigned STATS_READ_BOUND = 96;
  // a TCAM_WRITE without retire posts its completion within
  // TCAM_WRITE_BOUND cycles of its doorbell response
  localparam int unsigned TCAM_WRITE_BOUND = 1024;
  localparam int unsigned IRQ_DELAY = 2;
  localparam int unsigned AGE_PASS_FACTOR = 11;
  // bounds the specification leaves open, chosen here: completion polling
  // adds up to POLL_SLACK cycles to a command, and records are offered
  // within PASS_SLACK cycles of their frame
  localparam int unsigned POLL_SLACK = 64;
  localparam int unsigned PASS_SLACK = 48;
  // No record with a token is refused for room while the exc sink is ready
  // and token_period is at least TOKEN_ROOM_PERIOD. Tests that require every
  // record start their record frames at least TOKEN_AMPLE_PERIOD cycles
  // apart. A record is offered 40 or 41 cycles after its first beat, so a
  // one-beat record after a two-beat one can come a cycle early, and the
  // bucket needs TOKEN_AMPLE_BURST tokens to absorb it.
  localparam int unsigned TOKEN_ROOM_PERIOD = 8;
  localparam int unsigned TOKEN_AMPLE_PERIOD = 8;
  localparam int unsigned TOKEN_AMPLE_BURST = 2;
  // an IPv4 prefix of n bits is an address prefix of V4_PREFIX + n bits
  localparam int unsigned V4_PREFIX = 96;
  // metadata beat of a record, where hit shares a byte with seq and seq
  // ends in the byte of port
  localparam int unsigned HDR_META_BYTE = 64;
  localparam int unsigned HDR_SEQ_BYTE = HDR_META_BYTE + 4;
  localparam int unsigned HDR_PORT_BYTE = HDR_META_BYTE + 5;

  // counter indices, offset / 4 in a counter block
  localparam int C_FRAMES_IN = 0;
  localparam int C_BYTES_IN = 1;
  localparam int C_HITS = 2;
  localparam int C_MISSES = 3;
  localparam int C_RUNT = 4;
  localparam int C_MAC_ERR = 5;
  localparam int C_OVERSIZE = 6;
  localparam int C_NOT_READY = 7;
  localparam int C_LATE = 8;
  localparam int C_OUT_FULL = 9;
  localparam int C_ACTION = 10;
  localparam int C_TTL = 11;
  localparam int C_MISS_DROP = 12;
  localparam int C_EXC_SENT = 13;
  localparam int C_EXC_REF = 14;
  localparam int C_EDIT_HOST = 15;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;

  always #1 clk = ~clk;

  // Reset falls before the first edge, so that flops behind the asynchronous
  // reset see a falling edge in simulation and clear at once.
  initial begin
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // cycle in which reset was last released, numbered as the stream models
  // number their beats
  longint reset_rise_cycle = -1;
  logic   reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && !reset_seen) reset_rise_cycle = cycle;
    reset_seen = rst_n;
  end

  // Reset released at a planned cycle, with a frame started in that same
  // cycle. Both are set up one edge ahead from clocked processes, so the
  // order of processes at an edge does not matter.
  bit                      release_request = 1'b0;
  bit                      release_pending = 1'b0;
  longint                  release_cycle = -1;
  inv_model_pkg::inv_frame release_frames         [2];

  always @(posedge clk) begin
    if (release_request) begin
      release_request = 1'b0;
      release_cycle   = cycle + 2;
      foreach (release_frames[port]) begin
        if (release_frames[port] != null) release_frames[port].not_before = release_cycle;
      end
      release_pending = 1'b1;
    end else if (release_pending && cycle + 1 == release_cycle) begin
      rst_n <= 1'b1;
      release_pending = 1'b0;
    end
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic [       1:0]              rx_tvalid;
  logic [       1:0][ BEAT_W-1:0] rx_tdata;
  logic [       1:0][ KEEP_W-1:0] rx_tkeep;
  logic [       1:0]              rx_tlast;
  logic [       1:0]              rx_tuser;

  logic [       1:0]              tx_tvalid;
  logic [       1:0]              tx_tready;
  logic [       1:0][ BEAT_W-1:0] tx_tdata;
  logic [       1:0][ KEEP_W-1:0] tx_tkeep;
  logic [       1:0]              tx_tlast;
  logic [       1:0][QUEUE_W-1:0] tx_tdest;
  logic [       1:0][TUSER_W-1:0] tx_tuser;

  logic                           exc_tvalid;
  logic                           exc_tready;
  logic [BEAT_W-1:0]              exc_tdata;
  logic [KEEP_W-1:0]              exc_tkeep;
  logic                           exc_tlast;

  logic                           axil_awvalid;
  logic                           axil_awready;
  logic [ADDR_W-1:0]              axil_awaddr;
  logic [       2:0]              axil_awprot;
  logic                           axil_wvalid;
  logic                           axil_wready;
  logic [      31:0]              axil_wdata;
  logic [       3:0]              axil_wstrb;
  logic                           axil_bvalid;
  logic                           axil_bready;
  logic [       1:0]              axil_bresp;
  logic                           axil_arvalid;
  logic                           axil_arready;
  logic [ADDR_W-1:0]              axil_araddr;
  logic [       2:0]              axil_arprot;
  logic                           axil_rvalid;
  logic                           axil_rready;
  logic [      31:0]              axil_rdata;
  logic [       1:0]              axil_rresp;
  logic                           irq;

  inv_fce_nic #(
      .NUM_BANKS      (NUM_BANKS),
      .BANK_ENTRIES   (BANK_ENTRIES),
      .TCAM_ENTRIES   (TCAM_ENTRIES),
      .TCAM_SLICE_BITS(TCAM_SLICE_BITS)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .s_axis_rx0_tvalid_i(rx_tvalid[0]),
      .s_axis_rx0_tdata_i (rx_tdata[0]),
      .s_axis_rx0_tkeep_i (rx_tkeep[0]),
      .s_axis_rx0_tlast_i (rx_tlast[0]),
      .s_axis_rx0_tuser_i (rx_tuser[0]),
      .s_axis_rx1_tvalid_i(rx_tvalid[1]),
      .s_axis_rx1_tdata_i (rx_tdata[1]),
      .s_axis_rx1_tkeep_i (rx_tkeep[1]),
      .s_axis_rx1_tlast_i (rx_tlast[1]),
      .s_axis_rx1_tuser_i (rx_tuser[1]),
      .m_axis_tx0_tvalid_o(tx_tvalid[0]),
      .m_axis_tx0_tready_i(tx_tready[0]),
      .m_axis_tx0_tdata_o (tx_tdata[0]),
      .m_axis_tx0_tkeep_o (tx_tkeep[0]),
      .m_axis_tx0_tlast_o (tx_tlast[0]),
      .m_axis_tx0_tdest_o (tx_tdest[0]),
      .m_axis_tx0_tuser_o (tx_tuser[0]),
      .m_axis_tx1_tvalid_o(tx_tvalid[1]),
      .m_axis_tx1_tready_i(tx_tready[1]),
      .m_axis_tx1_tdata_o (tx_tdata[1]),
      .m_axis_tx1_tkeep_o (tx_tkeep[1]),
      .m_axis_tx1_tlast_o (tx_tlast[1]),
      .m_axis_tx1_tdest_o (tx_tdest[1]),
      .m_axis_tx1_tuser_o (tx_tuser[1]),
      .m_axis_exc_tvalid_o(exc_tvalid),
      .m_axis_exc_tready_i(exc_tready),
      .m_axis_exc_tdata_o (exc_tdata),
      .m_axis_exc_tkeep_o (exc_tkeep),
      .m_axis_exc_tlast_o (exc_tlast),
      .s_axil_awvalid_i   (axil_awvalid),
      .s_axil_awready_o   (axil_awready),
      .s_axil_awaddr_i    (axil_awaddr),
      .s_axil_awprot_i    (axil_awprot),
      .s_axil_wvalid_i    (axil_wvalid),
      .s_axil_wready_o    (axil_wready),
      .s_axil_wdata_i     (axil_wdata),
      .s_axil_wstrb_i     (axil_wstrb),
      .s_axil_bvalid_o    (axil_bvalid),
      .s_axil_bready_i    (axil_bready),
      .s_axil_bresp_o     (axil_bresp),
      .s_axil_arvalid_i   (axil_arvalid),
      .s_axil_arready_o   (axil_arready),
      .s_axil_araddr_i    (axil_araddr),
      .s_axil_arprot_i    (axil_arprot),
      .s_axil_rvalid_o    (axil_rvalid),
      .s_axil_rready_i    (axil_rready),
      .s_axil_rdata_o     (axil_rdata),
      .s_axil_rresp_o     (axil_rresp),
      .irq_o              (irq)
  );

  // ===========================================================================
  // Bus-functional models
  // ===========================================================================
  inv_axis_source_bfm #(
      .SEED(32'h0001_0001)
  ) u_rx0 (
      .clk_i   (clk),
      .cycle_i (cycle),
      .tvalid_o(rx_tvalid[0]),
      .tdata_o (rx_tdata[0]),
      .tkeep_o (rx_tkeep[0]),
      .tlast_o (rx_tlast[0]),
      .tuser_o (rx_tuser[0])
  );

  inv_axis_source_bfm #(
      .SEED(32'h0001_0002)
  ) u_rx1 (
      .clk_i   (clk),
      .cycle_i (cycle),
      .tvalid_o(rx_tvalid[1]),
      .tdata_o (rx_tdata[1]),
      .tkeep_o (rx_tkeep[1]),
      .tlast_o (rx_tlast[1]),
      .tuser_o (rx_tuser[1])
  );

  inv_axis_sink_bfm #(
      .SEED  (32'h0002_0001),
      .DEST_W(QUEUE_W),
      .USER_W(TUSER_W)
  ) u_tx0 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cycle_i (cycle),
      .tvalid_i(tx_tvalid[0]),
      .tdata_i (tx_tdata[0]),
      .tkeep_i (tx_tkeep[0]),
      .tlast_i (tx_tlast[0]),
      .tdest_i (tx_tdest[0]),
      .tuser_i (tx_tuser[0]),
      .tready_o(tx_tready[0])
  );

  inv_axis_sink_bfm #(
      .SEED  (32'h0002_0002),
      .DEST_W(QUEUE_W),
      .USER_W(TUSER_W)
  ) u_tx1 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cycle_i (cycle),
      .tvalid_i(tx_tvalid[1]),
      .tdata_i (tx_tdata[1]),
      .tkeep_i (tx_tkeep[1]),
      .tlast_i (tx_tlast[1]),
      .tdest_i (tx_tdest[1]),
      .tuser_i (tx_tuser[1]),
      .tready_o(tx_tready[1])
  );

  inv_axis_sink_bfm #(
      .SEED  (32'h0002_0003),
      .DEST_W(1),
      .USER_W(1)
  ) u_exc (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cycle_i (cycle),
      .tvalid_i(exc_tvalid),
      .tdata_i (exc_tdata),
      .tkeep_i (exc_tkeep),
      .tlast_i (exc_tlast),
      .tdest_i (1'b0),
      .tuser_i (1'b0),
      .tready_o(exc_tready)
  );

  inv_host_bfm u_host (
      .clk_i    (clk),
      .cycle_i  (cycle),
      .awvalid_o(axil_awvalid),
      .awready_i(axil_awready),
      .awaddr_o (axil_awaddr),
      .awprot_o (axil_awprot),
      .wvalid_o (axil_wvalid),
      .wready_i (axil_wready),
      .wdata_o  (axil_wdata),
      .wstrb_o  (axil_wstrb),
      .bvalid_i (axil_bvalid),
      .bready_o (axil_bready),
      .bresp_i  (axil_bresp),
      .arvalid_o(axil_arvalid),
      .arready_i(axil_arready),
      .araddr_o (axil_araddr),
      .arprot_o (axil_arprot),
      .rvalid_i (axil_rvalid),
      .rready_o (axil_rready),
      .rdata_i  (axil_rdata),
      .rresp_i  (axil_rresp)
  );

  // ===========================================================================
  // Reset window
  // ===========================================================================
  // Nothing is accepted, offered or answered while reset is asserted and in
  // the two cycles after its release that the synchronizer takes. irq_o may
  // take two cycles to fall. The first edge of the run is not checked.
  logic   [4:0] first_offers = '0;  // rx0, rx1, arvalid, awvalid, wvalid
  logic         quiet_last = 1'b0;
  longint       quiet_rise = -1;
  int           reset_edges = 0;
  int unsigned  quiet_checks = 0;

  always @(posedge clk) begin
    if (rst_n && !quiet_last) begin
      quiet_rise   = cycle;
      first_offers = {rx_tvalid[0], rx_tvalid[1], axil_arvalid, axil_awvalid, axil_wvalid};
    end
    quiet_last = rst_n;
    if (cycle > 0 && (!rst_n || cycle < quiet_rise + 2)) begin
      quiet_checks++;
      checks++;
      if (tx_tvalid != '0 || exc_tvalid || axil_awready || axil_wready || axil_arready ||
          axil_bvalid || axil_rvalid || (irq && reset_edges >= 2)) begin
        fail($sformatf(
             {"in reset or its synchronizer: tx tvalid %b exc tvalid %b awready %b wready %b ",
              "arready %b bvalid %b rvalid %b irq %b"},
             tx_tvalid, exc_tvalid, axil_awready, axil_wready, axil_arready, axil_bvalid,
             axil_rvalid, irq));
      end
    end
    if (!rst_n) reset_edges++;
    else if (cycle >= quiet_rise + 1) reset_edges = 0;
  end

  // last rise of irq_o, the cycle a completion was posted when only the cpl
  // cause is enabled and the queue was empty
  logic   irq_last = 1'b0;
  longint irq_rise = -1;

  longint irq_rises[$];

  always @(posedge clk) begin
    if (irq && !irq_last) begin
      irq_rise = cycle;
      irq_rises.push_back(cycle);
    end
    irq_last = irq;
  end

  // ===========================================================================
  // Check bookkeeping
  // ===========================================================================
  int unsigned checks;
  int unsigned errors;
  string       test_name;
  longint      watchdog_limit;

  function automatic void fail(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  function automatic void note(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================
  inv_model      model;
  inv_rng        rng;
  inv_frame      frames          [2] [           $];
  inv_rec_expect rec_expect      [2] [           $];
  inv_port_cfg_t port_cfg        [2];
  bit            allow_out_full  [2];
  bit            allow_late      [2];
  bit            tokens_ample    [2];
  bit            check_latency;
  bit            check_checksums;
  bit            paced;
  int unsigned   deep_percent;
  int unsigned   deep_frames     [2];
  longint        latency_ref     [2];
  int unsigned   latency_count   [2];
  int unsigned   floor_ver       [2];
  longint        exp_low         [2] [NUM_COUNTERS];
  longint        exp_high        [2] [NUM_COUNTERS];
  longint        rec_low         [2];
  longint        rec_high        [2];
  longint        tx_total        [2];
  longint        exc_total       [2];
  int unsigned   next_frame_id;
  int unsigned   next_rule_id;
  int unsigned   next_slot;
  // Graphs committed since reset, each with the cycle of its commit
  // response. A frame is parsed by the last graph committed by the cycle of
  // its first beat.
  inv_graph      graph_list      [$];
  longint        graph_from      [$];
  // MISS_CFG writes since reset, each with the cycles of its accept and its
  // response. A frame takes the value in force when its result is taken,
  // the old one before the accept and the new one after the response.
  typedef struct {
    longint        accepted;
    longint        done;
    inv_port_cfg_t cfg[2];
  } miss_write_t;
  miss_write_t   miss_writes     [$];

  function automatic inv_parse_t frame_parse(inv_frame frame);
    for (int idx = graph_list.size() - 1; idx >= 0; idx--) begin
      if (frame.first_cycle >= graph_from[idx]) begin
        return parse_frame_graph(frame.data, frame.port, graph_list[idx]);
      end
    end
    return parse_frame(frame.data, frame.port);
  endfunction

  function automatic void scoreboard_reset();
    model = new(NUM_BANKS, BANK_ENTRIES, TCAM_ENTRIES);
    u_host.model = model;
    u_host.history.delete();
    u_host.forget();
    graph_list.delete();
    graph_from.delete();
    miss_writes.delete();
    for (int port = 0; port < 2; port++) begin
      frames[port].delete();
      rec_expect[port].delete();
      port_cfg[port].miss_to_queue = 1'b1;
      port_cfg[port].miss_queue    = '0;
      allow_out_full[port]         = 1'b0;
      allow_late[port]             = 1'b0;
      tokens_ample[port]           = 1'b0;
      latency_ref[port]            = -1;
      latency_count[port]          = 0;
      floor_ver[port]              = 0;
      rec_low[port]                = 0;
      rec_high[port]               = 0;
      tx_total[port]               = 0;
      deep_frames[port]            = 0;
      exc_total[port]              = 0;
      for (int idx = 0; idx < NUM_COUNTERS; idx++) begin
        exp_low[port][idx]  = 0;
        exp_high[port][idx] = 0;
      end
    end
    u_tx0.frames.delete();
    u_tx1.frames.delete();
    u_exc.frames.delete();
  endfunction

  // ===========================================================================
  // Reset and basic access
  // ===========================================================================
  task automatic apply_reset(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_ready();
    logic [31:0] status;
    longint start;
    start = cycle;
    do begin
      u_host.reg_read(REG_STATUS, status);
    end while (!status[STATUS_READY] && cycle - start < 4 * RULE_IDS + 1000);
    check(status[STATUS_READY] == 1'b1, "STATUS.ready not set after the sweep");
    check(cycle - start <= RULE_IDS + 64 + 64, $sformatf(
          "sweep took %0d cycles, limit RULE_IDS + 64", cycle - start));
  endtask

  // After reset each port discards everything up to its first tlast, so a
  // frame is spent on each port before the test starts.
  task automatic resync_ports();
    repeat (10) @(posedge clk);
    for (int port = 0; port < 2; port++) begin
      inv_frame frame;
      frame = raw_frame(port, build_frame(default_spec()));
      frame.resync = 1'b1;
      send_frame(frame);
    end
    wait_sources();
  endtask

  task automatic start_up();
    scoreboard_reset();
    apply_reset(8);
    resync_ports();
    wait_ready();
    u_host.poll_enable = 1'b1;
  endtask

  task automatic reg_check(input logic [ADDR_W-1:0] addr, input logic [31:0] value,
                           input string what);
    logic [31:0] data;
    u_host.reg_read(addr, data);
    check(data == value, $sformatf("%s: read %h, %h expected", what, data, value));
  endtask

  task automatic set_miss_cfg(input bit to_queue0, input logic [7:0] queue0, input bit to_queue1,
                              input logic [7:0] queue1);
    miss_write_t write;
    logic [1:0] resp;
    u_host.u_master.write_timed(REG_MISS_CFG, {7'h0, to_queue1, queue1, 7'h0, to_queue0, queue0},
                                resp, write.accepted, write.done);
    check(resp == 2'b00, $sformatf("MISS_CFG write: response %0d", resp));
    port_cfg[0].miss_to_queue = to_queue0;
    port_cfg[0].miss_queue    = queue0;
    port_cfg[1].miss_to_queue = to_queue1;
    port_cfg[1].miss_queue    = queue1;
    write.cfg = port_cfg;
    miss_writes.push_back(write);
  endtask

  // the miss policies a frame may take, the certain one first and then any
  // of a write in progress when the result was taken
  function automatic void miss_policies(int port, longint taken, ref inv_port_cfg_t options[$]);
    inv_port_cfg_t settled;
    settled.miss_to_queue = 1'b1;
    settled.miss_queue    = '0;
    foreach (miss_writes[idx]) if (miss_writes[idx].done < taken) settled = miss_writes[idx].cfg[port];
    options.delete();
    options.push_back(settled);
    foreach (miss_writes[idx]) begin
      if (miss_writes[idx].accepted < taken && miss_writes[idx].done >= taken) begin
        options.push_back(miss_writes[idx].cfg[port]);
      end
    end
  endfunction

  task automatic set_tokens(input int unsigned port, input int unsigned period,
                            input int unsigned burst);
    u_host.reg_write(port == 0 ? REG_TOKEN_CFG0 : REG_TOKEN_CFG1, {12'h0, 4'(burst), 16'(period)});
    tokens_ample[port] = (burst >= TOKEN_AMPLE_BURST) && (period >= TOKEN_ROOM_PERIOD) &&
        (period <= TOKEN_AMPLE_PERIOD);
  endtask

  // ===========================================================================
  // Commands
  // ===========================================================================
  function automatic inv_cmd_t blank_cmd(inv_opcode_e opcode);
    /* verilator no_inline_task */
    return blank_command(opcode);
  endfunction


  function automatic logic [NUM_FIELDS-1:0] fields(input inv_field_e list[$]);
    /* verilator no_inline_task */
    logic [NUM_FIELDS-1:0] map;
    map = '0;
    foreach (list[idx]) map[list[idx]] = 1'b1;
    return map;
  endfunction

  // the profiles every test uses, as many as the build has banks
  task automatic setup_profiles();
    for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
      inv_profile_t profile;
      inv_cmd_t cmd;
      inv_cmd_rec rec;
      profile = standard_profile(bank);
      cmd = blank_command(CMD_PROFILE_SET);
      cmd.bank = BANK_W'(bank);
      cmd.profile = profile;
      u_host.run_expect(cmd, ST_OK, rec);
    end
  endtask

  task automatic exact_insert(input int unsigned bank, input inv_key_t key,
                              input int unsigned rule_id, input int unsigned prio,
                              input inv_action_t action, input int unsigned timeout,
                              output inv_cmd_rec rec);
    inv_cmd_t cmd;
    cmd         = blank_cmd(CMD_EXACT_INSERT);
    cmd.bank    = BANK_W'(bank);
    cmd.key     = key;
    cmd.rule_id = RULE_ID_W'(rule_id);
    cmd.prio    = PRIO_W'(prio);
    cmd.action  = action;
    cmd.timeout = TIMEOUT_W'(timeout);
    u_host.send(cmd, rec);
  endtask

  task automatic tcam_write(input int unsigned slot, input inv_key_t value, input inv_key_t mask,
                            input int unsigned rule_id, input int unsigned prio,
                            input inv_action_t action, input bit retire_en,
                            input int unsigned retire_slot, output inv_cmd_rec rec);
    inv_cmd_t cmd;
    cmd             = blank_cmd(CMD_TCAM_WRITE);
    cmd.slot        = TSLOT_W'(slot);
    cmd.key         = value;
    cmd.mask        = mask;
    cmd.rule_id     = RULE_ID_W'(rule_id);
    cmd.prio        = PRIO_W'(prio);
    cmd.action      = action;
    cmd.retire_en   = retire_en;
    cmd.retire_slot = TSLOT_W'(retire_slot);
    u_host.send(cmd, rec);
  endtask

  task automatic stats_read(input int unsigned rule_id, input bit clear, output inv_cmd_rec rec);
    inv_cmd_t cmd;
    cmd = blank_cmd(CMD_STATS_READ);
    cmd.rule_id = RULE_ID_W'(rule_id);
    cmd.clear = clear;
    u_host.run(cmd, rec);
  endtask

  // counters of a rule against the model, once every frame has been settled
  task automatic check_stats(input int unsigned rule_id);
    inv_cmd_rec rec;
    inv_counter counter;
    counter = model.counter_of(rule_id);
    stats_read(rule_id, 1'b0, rec);
    check(
        rec.status == ST_OK && rec.data0 >= counter.packets_low &&
          rec.data0 <= counter.packets_high && rec.data1 >= counter.bytes_low &&
          rec.data1 <= counter.bytes_high,
        $sformatf(
        "rule %0d counters %0d packets %0d bytes, model %0d..%0d and %0d..%0d",
        rule_id,
        rec.data0,
        rec.data1,
        counter.packets_low,
        counter.packets_high,
        counter.bytes_low,
        counter.bytes_high
        ));
  endtask

  // ===========================================================================
  // Actions and keys
  // ===========================================================================
  inv_stimulus stim;

  function automatic inv_action_t forward_to(int unsigned queue);
    /* verilator no_inline_task */
    return forward_action(queue);
  endfunction

  function automatic inv_action_t random_action(bit allow_push);
    return stim.random_action(allow_push);
  endfunction

  function automatic inv_frame_spec_t random_flow(int unsigned tag_percent);
    return stim.random_flow(tag_percent);
  endfunction

  // ===========================================================================
  // Traffic
  // ===========================================================================
  function automatic inv_frame make_frame(int unsigned port, inv_frame_spec_t spec);
    inv_frame frame;
    spec.payload_seed = 32'hF00D_0000 + next_frame_id;
    frame = new(next_frame_id, port, build_frame(spec));
    next_frame_id++;
    // L4 ports in the second beat
    if (spec.ipv4 && 14 + 4 * spec.tags + 20 + spec.ip_options + 4 > KEEP_W &&
        frame.data.size() > KEEP_W) begin
      deep_frames[port]++;
    end
    return frame;
  endfunction

  function automatic inv_frame raw_frame(int unsigned port, byte_q_t data);
    inv_frame frame;
    frame = new(next_frame_id, port, data);
    next_frame_id++;
    return frame;
  endfunction

  task automatic send_frame(input inv_frame frame);
    frames[frame.port].push_back(frame);
    if (frame.port == 0) u_rx0.send(frame);
    else u_rx1.send(frame);
  endtask

  task automatic wait_sources();
    while (!u_rx0.idle() || !u_rx1.idle()) @(posedge clk);
  endtask

  // sources idle, commands complete and the outputs quiet
  task automatic drain();
    int unsigned quiet;
    int unsigned last_beats;
    wait_sources();
    u_tx0.set_ready_percent(100);
    u_tx1.set_ready_percent(100);
    u_exc.set_ready_percent(100);
    u_host.wait_all(400000);
    quiet = 0;
    last_beats = 0;
    while (quiet < 400) begin
      int unsigned beats;
      @(posedge clk);
      beats = u_tx0.beats_taken + u_tx1.beats_taken + u_exc.beats_taken;
      if (beats == last_beats && !tx_tvalid[0] && !tx_tvalid[1] && !exc_tvalid) quiet++;
      else quiet = 0;
      last_beats = beats;
    end
  endtask

  // ===========================================================================
  // Offline matching of frames, outputs and records
  // ===========================================================================
  // Commands complete in doorbell order, so both counts below are prefixes
  // of the history and are found by bisection (history_ordered checks it).

  // commands whose completion was read before cycle t
  function automatic int unsigned done_before(longint at_cycle);
    int unsigned low;
    int unsigned high;
    low  = 0;
    high = u_host.history.size();
    while (low < high) begin
      int unsigned middle;
      middle = (low + high) / 2;
      if (u_host.history[middle].done && u_host.history[middle].done_cycle < at_cycle) begin
        low = middle + 1;
      end else begin
        high = middle;
      end
    end
    return low;
  endfunction

  // commands whose doorbell write was accepted by cycle t
  function automatic int unsigned accepted_by(longint at_cycle);
    int unsigned low;
    int unsigned high;
    low  = 0;
    high = u_host.history.size();
    while (low < high) begin
      int unsigned middle;
      middle = (low + high) / 2;
      if (u_host.history[middle].accept_cycle <= at_cycle) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  function automatic void history_ordered();
    int disorder;
    disorder = -1;
    for (int idx = 1; idx < u_host.history.size() && disorder < 0; idx++) begin
      inv_cmd_rec older;
      inv_cmd_rec newer;
      older = u_host.history[idx-1];
      newer = u_host.history[idx];
      if (newer.doorbell_cycle < older.doorbell_cycle || newer.accept_cycle < older.accept_cycle ||
          (newer.done && !(older.done && newer.done_cycle >= older.done_cycle))) begin
        disorder = idx;
      end
    end
    check(disorder < 0, $sformatf("command history out of order at entry %0d", disorder));
  endfunction

  function automatic void add_count(int port, int index, bit low, bit high, longint amount = 1);
    if (low) exp_low[port][index] += amount;
    if (high) exp_high[port][index] += amount;
  endfunction

  function automatic bit output_matches(inv_outcome outcome, inv_out_frame out);
    if (!outcome.forwards()) return 1'b0;
    return first_difference(
        outcome.data, out.data
    ) < 0 && out.tdest == outcome.queue && out.tuser == outcome.tuser;
  endfunction

  function automatic string mismatch_text(inv_frame frame, inv_outcome outcome, inv_out_frame out);
    int diff;
    if (out == null) begin
      return $sformatf(
          "frame %0d port %0d len %0d: expected %s, nothing seen",
          frame.id,
          frame.port,
          frame.data.size(),
          outcome.describe()
      );
    end
    diff = first_difference(outcome.data, out.data);
    return $sformatf(
        {
          "frame %0d port %0d len %0d in at %0d: expected %s tuser %h, seen len %0d ",
          "tdest %0d tuser %h, first byte difference at %0d (expected %s seen %s)"
        },
        frame.id,
        frame.port,
        frame.data.size(),
        frame.first_cycle,
        outcome.describe(),
        outcome.tuser,
        out.data.size(),
        out.tdest,
        out.tuser,
        diff,
        hex_bytes(
            outcome.data, (diff > 8) ? diff - 8 : 0, 16
        ),
        hex_bytes(
            out.data, (diff > 8) ? diff - 8 : 0, 16
        )
    );
  endfunction

  // cycle in which a classified frame raises its completion, from the cycles
  // of its first and last rx beats
  function automatic longint completion_at(longint first_cycle, longint last_cycle);
    /* verilator no_inline_task */
    longint head;
    longint tail;
    head = first_cycle + longint'(HEAD_COMPLETION);
    tail = last_cycle + longint'(TAIL_COMPLETION);
    return (tail > head) ? tail : head;
  endfunction

  function automatic longint completion_cycle(inv_frame frame);
    /* verilator no_inline_task */
    return completion_at(frame.first_cycle, frame.last_cycle);
  endfunction

  // bookkeeping of one classified frame whose possible outcomes are known
  function automatic void realize(int port, inv_frame frame, inv_outcome set[$], bit delivered,
                                  bit may_late, bit may_not_ready);
    bit vanish;
    bit all_hit;
    bit any_hit;
    bit all_record;
    bit any_record;
    bit all_forward;
    bit any_forward;
    inv_counter counters[$];
    inv_rec_expect expect_rec;
    vanish = !delivered && (may_late || may_not_ready);
    all_hit = 1'b1;
    any_hit = 1'b0;
    all_record = 1'b1;
    any_record = 1'b0;
    all_forward = 1'b1;
    any_forward = 1'b0;
    foreach (set[idx]) begin
      bit seen;
      all_hit &= (set[idx].rule != null);
      any_hit |= (set[idx].rule != null);
      all_record &= set[idx].record;
      any_record |= set[idx].record;
      all_forward &= set[idx].forwards();
      any_forward |= set[idx].forwards();
      if (set[idx].rule != null) begin
        seen = 1'b0;
        foreach (counters[known]) if (counters[known] == set[idx].rule.counter) seen = 1'b1;
        if (!seen) counters.push_back(set[idx].rule.counter);
      end
    end

    // port counters
    add_count(port, C_HITS, all_hit && !vanish, any_hit);
    add_count(port, C_MISSES, !any_hit && !vanish, !all_hit);
    add_count(port, C_LATE, 1'b0, vanish && may_late);
    add_count(port, C_NOT_READY, 1'b0, vanish && may_not_ready);
    begin
      bit all_fate[inv_fate_e];
      bit any_fate[inv_fate_e];
      inv_fate_e fate_list[5];
      fate_list = '{FATE_DROP_ACTION, FATE_DROP_TTL, FATE_DROP_MISS, FATE_TO_HOST, FATE_EDIT_HOST};
      foreach (fate_list[item]) begin
        all_fate[fate_list[item]] = 1'b1;
        any_fate[fate_list[item]] = 1'b0;
      end
      foreach (set[idx]) begin
        foreach (fate_list[item]) begin
          all_fate[fate_list[item]] &= (set[idx].fate == fate_list[item]);
          any_fate[fate_list[item]] |= (set[idx].fate == fate_list[item]);
        end
      end
      add_count(port, C_ACTION, all_fate[FATE_DROP_ACTION] && !vanish, any_fate[FATE_DROP_ACTION]);
      add_count(port, C_TTL, all_fate[FATE_DROP_TTL] && !vanish, any_fate[FATE_DROP_TTL]);
      add_count(port, C_MISS_DROP, all_fate[FATE_DROP_MISS] && !vanish, any_fate[FATE_DROP_MISS]);
      add_count(port, C_EDIT_HOST, all_fate[FATE_EDIT_HOST] && !vanish, any_fate[FATE_EDIT_HOST]);
    end
    if (!delivered) begin
      add_count(port, C_OUT_FULL, all_forward && !vanish && !may_late, any_forward);
    end

    // records
    rec_low[port] += (all_record && !vanish) ? 1 : 0;
    rec_high[port] += any_record ? 1 : 0;
    if (any_record) begin
      expect_rec = new();
      expect_rec.frame = frame;
      expect_rec.key = frame_parse(frame).key;
      foreach (set[idx]) if (set[idx].record) expect_rec.options.push_back(set[idx]);
      expect_rec.required = all_record && !vanish && tokens_ample[port];
      rec_expect[port].push_back(expect_rec);
    end

    // rule counters, the hit leaving with the frame completion
    foreach (counters[idx]) begin
      counters[idx].count(frame.data.size(), counters.size() == 1 && all_hit && !vanish);
      counters[idx].log_hit(frame.first_cycle, completion_cycle(frame), frame.data.size(),
                            counters.size() == 1 && all_hit && !vanish);
    end
  endfunction

  // match one port's frames with its tx output, in frame order
  function automatic void match_port(int port);
    inv_out_frame outs[$];
    int out_index;
    if (port == 0) begin
      outs = u_tx0.frames;
      u_tx0.frames.delete();
    end else begin
      outs = u_tx1.frames;
      u_tx1.frames.delete();
    end
    tx_total[port] += outs.size();
    out_index = 0;

    foreach (frames[port][frame_index]) begin
      inv_frame frame;
      inv_in_drop_e in_drop;
      inv_parse_t parsed;
      int unsigned low_ver;
      int unsigned high_ver;
      inv_rule rules[$];
      int unsigned first_ver[$];
      inv_outcome outcomes[$];
      inv_outcome chosen[$];
      int unsigned chosen_ver;
      inv_port_cfg_t policies[$];
      bit delivered;
      frame = frames[port][frame_index];
      if (frame.resync) continue;
      if (!frame.sent) begin
        fail($sformatf("frame %0d port %0d was never sent", frame.id, port));
        continue;
      end

      // ingress
      in_drop = ingress_drop(frame.data.size(), frame.mac_error);
      add_count(port, C_FRAMES_IN, 1'b1, 1'b1);
      add_count(port, C_BYTES_IN, 1'b1, 1'b1,
                (frame.data.size() > BYTES_LIMIT) ? BYTES_LIMIT : frame.data.size());
      if (in_drop != DROP_NONE) begin
        int index;
        index = (in_drop == DROP_RUNT) ? C_RUNT : (in_drop == DROP_MAC_ERR) ? C_MAC_ERR : C_OVERSIZE;
        add_count(port, index, !frame.may_not_ready, 1'b1);
        add_count(port, C_NOT_READY, 1'b0, frame.may_not_ready);
        continue;
      end

      // Versions the lookup may have seen. A command whose doorbell write is
      // accepted after the last lookup cycle cannot have committed before it.
      parsed  = frame_parse(frame);
      low_ver = done_before(frame.first_cycle);
      if (low_ver < floor_ver[port]) low_ver = floor_ver[port];
      high_ver = accepted_by(frame.first_cycle + LOOKUP_LAST);
      if (high_ver < low_ver) high_ver = low_ver;
      miss_policies(port, frame.first_cycle + HEAD_COMPLETION, policies);
      for (int unsigned at_ver = low_ver; at_ver <= high_ver; at_ver++) begin
        inv_rule rule;
        bit seen;
        rule = model.lookup(parsed.key, at_ver);
        seen = 1'b0;
        foreach (rules[idx]) if (rules[idx] == rule) seen = 1'b1;
        if (!seen) begin
          rules.push_back(rule);
          foreach (policies[option]) begin
            if (rule != null && option != 0) break;
            first_ver.push_back(at_ver);
            outcomes.push_back(frame_outcome(frame.data, parsed, rule, policies[option]));
          end
        end
      end

      // delivered as one of the outcomes
      delivered  = 1'b0;
      chosen_ver = high_ver;
      if (out_index < outs.size()) begin
        foreach (outcomes[idx]) begin
          if (output_matches(outcomes[idx], outs[out_index])) begin
            chosen.push_back(outcomes[idx]);
            if (first_ver[idx] < chosen_ver) chosen_ver = first_ver[idx];
          end
        end
      end
      if (chosen.size() != 0) begin
        inv_out_frame out;
        out = outs[out_index];
        out_index++;
        delivered = 1'b1;
        floor_ver[port] = chosen_ver;
        realize(port, frame, chosen, 1'b1, 1'b0, 1'b0);
        if (check_checksums) begin
          string why;
          checks++;
          if (!checksums_ok(out.data, why)) begin
            fail($sformatf(
                 "frame %0d port %0d: %s wrong on tx, recomputed from scratch", frame.id, port, why
                 ));
          end
        end
        if (check_latency && frame.last_cycle - frame.first_cycle <= CUT_SPAN) begin
          longint latency;
          latency = out.first_cycle - frame.first_cycle;
          checks++;
          if (latency_ref[port] < 0) latency_ref[port] = latency;
          if (latency != PASS_LATENCY) begin
            fail($sformatf(
                 "frame %0d port %0d latency %0d, earlier frames %0d (PASS_LATENCY %0d)",
                 frame.id,
                 port,
                 latency,
                 latency_ref[port],
                 PASS_LATENCY
                 ));
          end
          latency_count[port]++;
        end
        checks++;
        continue;
      end

      // not delivered
      begin
        inv_outcome kept[$];
        bit may_drop;
        int unsigned kept_ver;
        may_drop = allow_out_full[port] || allow_late[port] || frame.may_not_ready;
        kept_ver = high_ver;
        foreach (outcomes[idx]) begin
          if (!outcomes[idx].forwards() || may_drop) begin
            kept.push_back(outcomes[idx]);
            if (first_ver[idx] < kept_ver) kept_ver = first_ver[idx];
          end
        end
        checks++;
        if (kept.size() != 0) begin
          if (!may_drop) floor_ver[port] = kept_ver;
          realize(port, frame, kept, 1'b0, allow_late[port], frame.may_not_ready);
        end else begin
          fail(mismatch_text(frame, outcomes[0], (out_index < outs.size()) ? outs[out_index] : null
               ));
          if (out_index < outs.size()) out_index++;
          realize(port, frame, outcomes, 1'b1, 1'b0, 1'b0);
        end
      end
    end

    while (out_index < outs.size()) begin
      fail($sformatf(
           "port %0d: output frame len %0d tdest %0d tuser %h at %0d matches no frame",
           port,
           outs[out_index].data.size(),
           outs[out_index].tdest,
           outs[out_index].tuser,
           outs[out_index].first_cycle
           ));
      out_index++;
    end
    frames[port].delete();
  endfunction

  // sequence number bits of the record header are informative only
  function automatic bit record_matches(inv_rec_expect expect_rec, inv_outcome option,
                                        inv_out_frame out);
    /* verilator no_inline_task */
    byte_q_t want;
    inv_exc_hdr_t header;
    header =
        exc_header(option, expect_rec.frame.port, expect_rec.frame.data.size(), expect_rec.key);
    want = exc_record_bytes(expect_rec.frame.data, header);
    if (want.size() != out.data.size()) return 1'b0;
    for (int idx = 0; idx < want.size(); idx++) begin
      bit [7:0] mask;
      mask = 8'hFF;
      if (idx == HDR_SEQ_BYTE) mask = 8'h01;
      if (idx == HDR_PORT_BYTE) mask = 8'hFE;
      if (((want[idx] ^ out.data[idx]) & mask) != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void match_records();
    inv_out_frame per_port[2][$];
    foreach (u_exc.frames[idx]) begin
      inv_out_frame out;
      int port;
      out  = u_exc.frames[idx];
      port = (out.data.size() > HDR_PORT_BYTE) ? int'(out.data[HDR_PORT_BYTE][1]) : 0;
      per_port[port].push_back(out);
    end
    u_exc.frames.delete();
    for (int port = 0; port < 2; port++) begin
      int rec_index;
      exc_total[port] += per_port[port].size();
      rec_index = 0;
      foreach (rec_expect[port][idx]) begin
        inv_rec_expect expect_rec;
        bit found;
        expect_rec = rec_expect[port][idx];
        found = 1'b0;
        if (rec_index < per_port[port].size()) begin
          foreach (expect_rec.options[option]) begin
            if (record_matches(
                    expect_rec, expect_rec.options[option], per_port[port][rec_index]
                )) begin
              found = 1'b1;
            end
          end
        end
        if (found) begin
          rec_index++;
          checks++;
        end else if (expect_rec.required) begin
          fail($sformatf(
               "port %0d frame %0d: record %s missing or wrong (next record len %0d)",
               port,
               expect_rec.frame.id,
               expect_rec.options[0].reason.name(),
               (rec_index < per_port[port].size()) ? per_port[port][rec_index].data.size() : 0
               ));
        end
      end
      while (rec_index < per_port[port].size()) begin
        fail($sformatf(
             "port %0d: record len %0d at %0d matches no frame",
             port,
             per_port[port][rec_index].data.size(),
             per_port[port][rec_index].first_cycle
             ));
        rec_index++;
      end
      rec_expect[port].delete();
    end
  endfunction

  // port counters against the model and the accounting identities
  task automatic check_counters();
    logic [31:0] value[2][NUM_COUNTERS];
    for (int port = 0; port < 2; port++) begin
      logic [31:0] counts[NUM_COUNTERS];
      u_host.read_counters(port, counts);
      value[port] = counts;
    end
    for (int port = 0; port < 2; port++) begin
      longint in_sum;
      longint tx_sum;
      for (int idx = 0; idx <= C_EDIT_HOST; idx++) begin
        if (idx == C_EXC_SENT || idx == C_EXC_REF) continue;
        check(
            longint'(value[port][idx]) >= exp_low[port][idx] &&
              longint'(value[port][idx]) <= exp_high[port][idx],
            $sformatf(
            "port %0d %s = %0d, model %0d..%0d",
            port,
            counter_name(idx),
            value[port][idx],
            exp_low[port][idx],
            exp_high[port][idx]
            ));
      end
      in_sum = longint'(value[port][C_HITS]) + value[port][C_MISSES] + value[port][C_RUNT] +
               value[port][C_MAC_ERR] + value[port][C_OVERSIZE] + value[port][C_NOT_READY] +
               value[port][C_LATE];
      check(in_sum == longint'(value[port][C_FRAMES_IN]), $sformatf(
            "port %0d: hits %0d + misses %0d + ingress drops + late = %0d, frames in %0d",
            port,
            value[port][C_HITS],
            value[port][C_MISSES],
            in_sum,
            value[port][C_FRAMES_IN]
            ));
      tx_sum = longint'(value[port][C_HITS]) + value[port][C_MISSES] - value[port][C_ACTION] -
               value[port][C_TTL] - value[port][C_MISS_DROP] - value[port][C_OUT_FULL] -
               value[port][C_EDIT_HOST];
      check(tx_sum == tx_total[port], $sformatf(
            "port %0d: %0d frames on tx, counters give %0d", port, tx_total[port], tx_sum));
      check(
          longint'(value[port][C_EXC_SENT]) == exc_total[port], $sformatf(
          "port %0d: EXC_SENT %0d, %0d records seen", port, value[port][C_EXC_SENT], exc_total[port]
          ));
      check(
          longint'(value[port][C_EXC_SENT]) + value[port][C_EXC_REF] >= rec_low[port] &&
            longint'(value[port][C_EXC_SENT]) + value[port][C_EXC_REF] <= rec_high[port],
          $sformatf(
          "port %0d: EXC_SENT %0d + EXC_REFUSED %0d, model %0d..%0d records",
          port,
          value[port][C_EXC_SENT],
          value[port][C_EXC_REF],
          rec_low[port],
          rec_high[port]
          ));
      if (tokens_ample[port]) begin
        check(value[port][C_EXC_REF] == 0, $sformatf(
              "port %0d: %0d records refused with tokens to spare", port, value[port][C_EXC_REF]));
      end
      note($sformatf(
           "port %0d: in %0d hits %0d misses %0d tx %0d records %0d refused %0d",
           port,
           value[port][C_FRAMES_IN],
           value[port][C_HITS],
           value[port][C_MISSES],
           tx_total[port],
           value[port][C_EXC_SENT],
           value[port][C_EXC_REF]
           ));
    end
  endtask

  // every frame sent so far against the model, then the counters
  // STATS_READ results against their windows, for reads completed before a
  // cycle up to which every frame has been matched
  int unsigned reads_checked = 0;

  function automatic void check_reads(longint known_until);
    string faults[$];
    int unsigned count;
    count = model.check_reads(known_until, faults);
    checks += count;
    reads_checked += count;
    foreach (faults[idx]) fail(faults[idx]);
  endfunction

  task automatic settle_now();
    longint known_until;
    known_until = cycle;
    drain();
    history_ordered();
    match_port(0);
    match_port(1);
    match_records();
    check_counters();
    check_reads(known_until);
    check(u_tx0.errors == 0 && u_tx1.errors == 0 && u_exc.errors == 0,
          "stream protocol errors on tx or exc");
  endtask

  // Every caller hands the work to one process, so the matching code exists
  // once in the compiled model instead of once per call.
  bit settle_request;
  bit settle_done;

  task automatic settle();
    settle_done = 1'b0;
    settle_request = 1'b1;
    wait (settle_done);
  endtask

  initial begin
    settle_request = 1'b0;
    settle_done = 1'b0;
    forever begin
      wait (settle_request);
      settle_request = 1'b0;
      settle_now();
      settle_done = 1'b1;
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================
  `include "tb_dispatch.svh"
  `include "tb_fce_nic_tests.svh"
  `include "tb_fce_nic_spec.svh"
  `include "tb_fce_nic_spec_path.svh"
  `include "tb_fce_nic_spec_regs.svh"
  `include "tb_fce_nic_spec_age.svh"
  `include "tb_fce_nic_graph.svh"
  `include "tb_fce_nic_wide.svh"
  `include "tb_fce_nic_parse.svh"
  `include "tb_fce_nic_late.svh"

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  // test sequences
  `TB_TEST(smoke)
  `TB_TEST(line_rate)
  `TB_TEST(accounting)
  `TB_TEST(drops)
  `TB_TEST(parse_directed)
  `TB_TEST(rewrite)
  `TB_TEST(exc_both_ports)
  `TB_TEST(exc_burst)
  `TB_TEST(late_burst)
  `TB_TEST(jumbo)
  `TB_TEST(oversize)
  `TB_TEST(push_burst)
  `TB_TEST(hitless_update)
  `TB_TEST(tcam_retire_hitless)
  `TB_TEST(retire_reuse)
  `TB_TEST(stats_under_load)
  `TB_TEST(reset_mid_traffic)
  `TB_TEST(rule_hit_every_cycle)
  `TB_TEST(delete_in_flight)

  `TB_TEST_STEPS(line_rate_paced, start_paced();
                                  test_line_rate();
                                  check_paced();)

  `TB_TEST_STEPS(accounting_paced, start_paced();
                                   test_accounting();
                                   check_paced();
                                   print_latency();)

  `TB_TEST_STEPS(rewrite_paced, start_paced();
                                test_rewrite();
                                check_paced();
                                print_latency();)

  `TB_TEST(overload)
  `TB_TEST(token_refill)
  `TB_TEST(full_insert)
  `TB_TEST(stats_edge)
  `TB_TEST(register_map)
  `TB_TEST(reset_doorbell)

  // specification traces
  `TB_TEST(command_errors)
  `TB_TEST(tie_order)
  `TB_TEST(event_overflow)
  `TB_TEST(malformed_edits)

  // frame path traces
  `TB_TEST(spec_profile_hash)
  `TB_TEST(spec_checksums)
  `TB_TEST(spec_output_fifo)

  // register and queue traces
  `TB_TEST(spec_tokens)
  `TB_TEST(spec_register_order)
  `TB_TEST(spec_counter_wrap)
  `TB_TEST(spec_irq)
  `TB_TEST(spec_reset_sweep)
  `TB_TEST(spec_error_clear)
  `TB_TEST(miss_cfg_flight)

  // command, counter and aging traces
  `TB_TEST(spec_idle_timers)
  `TB_TEST(spec_aging_pass)
  `TB_TEST(spec_insert_latency)
  `TB_TEST(spec_counter_wrap64)

  // 512-bit key and records
  `TB_TEST(wide_records)
  `TB_TEST(wide_prefixes_nic)
  `TB_TEST(family_split_nic)

  // programmable parser and tunnel edits
  `TB_TEST(line_rate_v6)
  `TB_TEST(must_parse)
  `TB_TEST(parse_limits)
  `TB_TEST(ipv6_ext)
  `TB_TEST(rewrite_v6)
  `TB_TEST(dr26_families)
  `TB_TEST(dr27_tunnel_edits)

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    checks = 0;
    errors = 0;
    next_frame_id = 1;
    next_rule_id = 1;
    next_slot = 0;
    stim = new(stream_seed(32'hC0FF_EE01));
    rng = stim.rng;
    check_latency = 1'b0;
    check_checksums = 1'b0;
    paced = 1'b0;
    deep_percent = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("cycles=%d", watchdog_limit)) watchdog_limit = 4_000_000;
    note($sformatf(
         "test %s, %0d banks of %0d, %0d ternary, slice %0d",
         test_name,
         NUM_BANKS,
         BANK_ENTRIES,
         TCAM_ENTRIES,
         TCAM_SLICE_BITS
         ));
    `TB_RUN_TEST
    if (test_found) begin
      // Reads after the last settle. Frames still unmatched are settled
      // first, so every read can be checked against its window.
      if (model.reads_left() != 0 &&
          (frames[0].size() != 0 || frames[1].size() != 0 || !u_rx0.idle() || !u_rx1.idle())) begin
        settle();
      end
      check_reads(cycle);
      check(model.reads_left() == 0, $sformatf(
            "%0d STATS_READ results left unchecked at the end", model.reads_left()));
      note($sformatf("STATS_READ windows: %0d results checked, longest counting lag %0d cycles",
                     reads_checked, model.worst_lag()));
      note($sformatf({"empty completion queue: data registers checked %0d times, %0d after a ",
                      "completion with data"}, u_host.empty_checks, u_host.stale_checks));
    end else begin
      fail($sformatf("unknown test %s", test_name));
    end
    checks += u_host.checks;
    errors += u_host.errors + u_host.u_master.errors + u_tx0.errors + u_tx1.errors + u_exc.errors;
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
      $finish;
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
      $fatal(1, "test %s failed", test_name);
    end
  end

  // cycle watchdog
  initial begin
    #1;
    wait (watchdog_limit > 0);
    while (cycle < watchdog_limit) @(posedge clk);
    $display("TEST FAILED watchdog at cycle %0d", cycle);
    $fatal(1, "watchdog");
  end

endmodule
