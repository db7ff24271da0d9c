// =============================================================================
// tb_fce_lookup.sv : top-level testbench of the lookup variant
// =============================================================================

module tb_fce_lookup #(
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
  localparam int unsigned RESULT_DELAY = RESULT_CYCLES;
  // bounds the specification leaves open, chosen here: a command other
  // than an insert that relocates completes within COMMAND_BOUND cycles of
  // its doorbell with the default reservation, polling included
  localparam int unsigned COMMAND_BOUND = 1024 + 64;
  // a TCAM_WRITE without retire posts its completion within
  // TCAM_WRITE_BOUND cycles of its doorbell response
  localparam int unsigned TCAM_WRITE_BOUND = 1024;
  // completion polling adds up to POLL_SLACK cycles to a command
  localparam int unsigned POLL_SLACK = 64;

  // aging and counter figures of the specification: the longest pass, the
  // shortest tick that skips none, and the STATS_READ bound from the
  // doorbell response to the completion
  localparam int unsigned PASS_BOUND = 11 * RULE_IDS;
  localparam int unsigned AGE_TICK_MIN = 11 * RULE_IDS;
  localparam int unsigned STATS_READ_BOUND = 96;
  localparam int unsigned IRQ_DELAY = 2;
  localparam int unsigned EVENT_POLL = 100;

  localparam int C_FRAMES_IN = 0;
  localparam int C_BYTES_IN = 1;
  localparam int C_HITS = 2;
  localparam int C_MISSES = 3;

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

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                        key_valid;
  logic                        key_ready;
  inv_key_t                    key;
  logic        [   META_W-1:0] key_meta;
  logic        [    LEN_W-1:0] key_len;
  logic                        res_valid;
  logic                        res_hit;
  logic        [RULE_ID_W-1:0] res_rule_id;
  logic        [   PRIO_W-1:0] res_prio;
  inv_action_t                 res_action;
  logic        [   META_W-1:0] res_meta;

  logic                        axil_awvalid;
  logic                        axil_awready;
  logic        [   ADDR_W-1:0] axil_awaddr;
  logic        [          2:0] axil_awprot;
  logic                        axil_wvalid;
  logic                        axil_wready;
  logic        [         31:0] axil_wdata;
  logic        [          3:0] axil_wstrb;
  logic                        axil_bvalid;
  logic                        axil_bready;
  logic        [          1:0] axil_bresp;
  logic                        axil_arvalid;
  logic                        axil_arready;
  logic        [   ADDR_W-1:0] axil_araddr;
  logic        [          2:0] axil_arprot;
  logic                        axil_rvalid;
  logic                        axil_rready;
  logic        [         31:0] axil_rdata;
  logic        [          1:0] axil_rresp;
  logic                        irq;

  inv_fce_lookup #(
      .NUM_BANKS      (NUM_BANKS),
      .BANK_ENTRIES   (BANK_ENTRIES),
      .TCAM_ENTRIES   (TCAM_ENTRIES),
      .TCAM_SLICE_BITS(TCAM_SLICE_BITS)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .key_valid_i     (key_valid),
      .key_ready_o     (key_ready),
      .key_i           (key),
      .key_meta_i      (key_meta),
      .key_len_i       (key_len),
      .res_valid_o     (res_valid),
      .res_hit_o       (res_hit),
      .res_rule_id_o   (res_rule_id),
      .res_prio_o      (res_prio),
      .res_action_o    (res_action),
      .res_meta_o      (res_meta),
      .s_axil_awvalid_i(axil_awvalid),
      .s_axil_awready_o(axil_awready),
      .s_axil_awaddr_i (axil_awaddr),
      .s_axil_awprot_i (axil_awprot),
      .s_axil_wvalid_i (axil_wvalid),
      .s_axil_wready_o (axil_wready),
      .s_axil_wdata_i  (axil_wdata),
      .s_axil_wstrb_i  (axil_wstrb),
      .s_axil_bvalid_o (axil_bvalid),
      .s_axil_bready_i (axil_bready),
      .s_axil_bresp_o  (axil_bresp),
      .s_axil_arvalid_i(axil_arvalid),
      .s_axil_arready_o(axil_arready),
      .s_axil_araddr_i (axil_araddr),
      .s_axil_arprot_i (axil_arprot),
      .s_axil_rvalid_o (axil_rvalid),
      .s_axil_rready_i (axil_rready),
      .s_axil_rdata_o  (axil_rdata),
      .s_axil_rresp_o  (axil_rresp),
      .irq_o           (irq)
  );

  // ===========================================================================
  // Bus-functional models
  // ===========================================================================
  inv_key_driver_bfm #(
      .SEED(32'h0003_0001)
  ) u_keys (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cycle_i      (cycle),
      .key_valid_o  (key_valid),
      .key_ready_i  (key_ready),
      .key_o        (key),
      .key_meta_o   (key_meta),
      .key_len_o    (key_len),
      .res_valid_i  (res_valid),
      .res_hit_i    (res_hit),
      .res_rule_id_i(res_rule_id),
      .res_prio_i   (res_prio),
      .res_action_i (res_action),
      .res_meta_i   (res_meta)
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
  // Reservation monitor
  // ===========================================================================
  // With RESERVE = N, ready is low in exactly one cycle of every N once the
  // sweep has ended. The monitor checks the spacing of the low cycles. Above
  // N = 3 the counter credit may add low cycles, so only the longest
  // spacing is checked there.
  int unsigned reserve_expect;
  bit          reserve_watch;
  longint      last_low;
  longint      ready_cycles;
  longint      watched_cycles;

  always @(posedge clk) begin
    if (rst_n && reserve_watch) begin
      watched_cycles++;
      if (key_ready) ready_cycles++;
      if (!key_ready) begin
        if (last_low >= 0) begin
          checks++;
          if (cycle - last_low != reserve_expect && (reserve_expect <= 3 ||
                                                      cycle - last_low > reserve_expect)) begin
            fail($sformatf(
                 "key_ready low at %0d and %0d, RESERVE %0d", last_low, cycle, reserve_expect));
          end
        end
        last_low = cycle;
      end else if (reserve_expect >= 1 && last_low >= 0 && cycle - last_low > reserve_expect) begin
        fail($sformatf(
             "key_ready high from %0d to %0d, RESERVE %0d", last_low + 1, cycle, reserve_expect));
        last_low = cycle;
      end
    end
  end

  // ===========================================================================
  // Reset window
  // ===========================================================================
  // Reset released at a planned cycle, set up one edge ahead from a clocked
  // process, so the order of processes at an edge does not matter.
  longint reset_rise_cycle = -1;
  logic   reset_seen = 1'b0;
  int     reset_edges = 0;
  bit     release_request = 1'b0;
  bit     release_pending = 1'b0;
  longint release_cycle = -1;
  // key_valid, arvalid, awvalid and wvalid in the first cycle after reset
  logic   [3:0] first_offers = '0;
  int unsigned  quiet_checks = 0;

  always @(posedge clk) begin
    if (release_request) begin
      release_request = 1'b0;
      release_cycle   = cycle + 2;
      release_pending = 1'b1;
    end else if (release_pending && cycle + 1 == release_cycle) begin
      rst_n <= 1'b1;
      release_pending = 1'b0;
    end
  end

  // Nothing is accepted, offered or answered while reset is asserted and in
  // the two cycles after its release that the synchronizer takes. irq_o may
  // take two cycles to fall. The first edge of the run is not checked.
  always @(posedge clk) begin
    if (rst_n && !reset_seen) begin
      reset_rise_cycle = cycle;
      first_offers = {key_valid, axil_arvalid, axil_awvalid, axil_wvalid};
    end
    reset_seen = rst_n;
    if (cycle > 0 && (!rst_n || cycle < reset_rise_cycle + 2)) begin
      quiet_checks++;
      checks++;
      if (key_ready || res_valid || axil_awready || axil_wready || axil_arready || axil_bvalid ||
          axil_rvalid || (irq && reset_edges >= 2)) begin
        fail($sformatf(
             {"in reset or its synchronizer: key_ready %b res_valid %b awready %b wready %b ",
              "arready %b bvalid %b rvalid %b irq %b"},
             key_ready, res_valid, axil_awready, axil_wready, axil_arready, axil_bvalid,
             axil_rvalid, irq));
      end
    end
    if (!rst_n) reset_edges++;
    else if (cycle >= reset_rise_cycle + 1) reset_edges = 0;
  end

  // last rise of irq_o, the time a completion was posted when only the
  // cpl cause is enabled
  logic   irq_last;
  longint irq_rise;

  longint irq_rises[$];

  always @(posedge clk) begin
    if (irq && !irq_last) begin
      irq_rise = cycle;
      irq_rises.push_back(cycle);
    end
    irq_last = irq;
  end

  function automatic longint posted_cycle(input inv_cmd_rec rec);
    if (irq_rise >= rec.response_cycle && irq_rise <= rec.done_cycle) return irq_rise;
    return rec.done_cycle;
  endfunction

  task automatic watch_reserve(input int unsigned value);
    reserve_watch = 1'b0;
    u_host.reg_write(REG_RESERVE, value);
    reserve_expect = value;
    repeat (4) @(posedge clk);
    last_low       = -1;
    ready_cycles   = 0;
    watched_cycles = 0;
    reserve_watch  = (value != 0);
  endtask

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  inv_model    model;
  inv_rng      rng;
  int unsigned floor_ver;
  longint      exp_low      [NUM_COUNTERS];
  longint      exp_high     [NUM_COUNTERS];
  int unsigned next_meta;
  int unsigned next_rule_id;

  function automatic void scoreboard_reset();
    model = new(NUM_BANKS, BANK_ENTRIES, TCAM_ENTRIES);
    u_host.model = model;
    u_host.history.delete();
    u_host.forget();
    floor_ver = 0;
    for (int idx = 0; idx < NUM_COUNTERS; idx++) begin
      exp_low[idx]  = 0;
      exp_high[idx] = 0;
    end
    u_keys.flush();
    u_keys.accepted.delete();
    u_keys.results.delete();
  endfunction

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

  task automatic start_up();
    scoreboard_reset();
    reserve_watch = 1'b0;
    apply_reset(8);
    wait_ready();
    u_host.poll_enable = 1'b1;
  endtask

  task automatic reg_check(input logic [ADDR_W-1:0] addr, input logic [31:0] value,
                           input string what);
    logic [31:0] data;
    u_host.reg_read(addr, data);
    check(data == value, $sformatf("%s: read %h, %h expected", what, data, value));
  endtask

  // Completions come in doorbell order, so the done commands form a prefix
  // of the history with rising completion cycles, and doorbell cycles rise
  // along the whole history. Both counts are found by bisection.
  function automatic int unsigned done_before(longint at_cycle);
    int unsigned low;
    int unsigned high;
    low  = 0;
    high = u_host.history.size();
    while (low < high) begin
      int unsigned middle;
      middle = (low + high) / 2;
      if (u_host.history[middle].done && u_host.history[middle].done_cycle < at_cycle)
        low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  function automatic int unsigned rung_before(longint at_cycle);
    int unsigned low;
    int unsigned high;
    low  = 0;
    high = u_host.history.size();
    while (low < high) begin
      int unsigned middle;
      middle = (low + high) / 2;
      if (u_host.history[middle].doorbell_cycle < at_cycle) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  function automatic bit result_is(inv_key_item item, inv_rule rule);
    /* verilator no_inline_task */
    if (rule == null) return !item.hit && item.rule_id == 0 && item.prio == 0 && item.action == '0;
    return item.hit && item.rule_id == rule.rule_id && item.prio == rule.prio &&
        item.action == rule.action;
  endfunction

  // every accepted key against its result, in order and at its fixed delay
  function automatic void match_results();
    int count;
    count = (u_keys.accepted.size() < u_keys.results.size()) ? u_keys.accepted.size() :
                                                               u_keys.results.size();
    check(u_keys.accepted.size() == u_keys.results.size(), $sformatf(
          "%0d keys accepted, %0d results", u_keys.accepted.size(), u_keys.results.size()));
    for (int idx = 0; idx < count; idx++) begin
      inv_key_item sent;
      inv_key_item seen;
      int unsigned low_ver;
      int unsigned high_ver;
      inv_rule candidates[$];
      int unsigned first_ver[$];
      int chosen;
      sent = u_keys.accepted[idx];
      seen = u_keys.results[idx];
      checks++;
      if (seen.result_cycle != sent.accept_cycle + RESULT_DELAY || seen.meta != sent.meta) begin
        fail($sformatf(
             "key meta %h accepted at %0d: result meta %h at %0d, %0d cycles expected",
             sent.meta,
             sent.accept_cycle,
             seen.meta,
             seen.result_cycle,
             RESULT_DELAY
             ));
      end

      low_ver = done_before(sent.accept_cycle);
      if (low_ver < floor_ver) low_ver = floor_ver;
      high_ver = rung_before(seen.result_cycle);
      if (high_ver < low_ver) high_ver = low_ver;
      for (int unsigned at_ver = low_ver; at_ver <= high_ver; at_ver++) begin
        inv_rule rule;
        bit known;
        rule  = model.lookup(sent.key, at_ver);
        known = 1'b0;
        foreach (candidates[other]) if (candidates[other] == rule) known = 1'b1;
        if (!known) begin
          candidates.push_back(rule);
          first_ver.push_back(at_ver);
        end
      end
      chosen = -1;
      foreach (candidates[other])
      if (chosen < 0 && result_is(seen, candidates[other])) chosen = other;
      if (chosen < 0) begin
        inv_rule want;
        want = candidates[0];
        fail($sformatf(
             {
               "key meta %h accepted at %0d (versions %0d..%0d): result hit %0d rule %0d ",
               "prio %0d action %h, expected %s action %h"
             },
             sent.meta,
             sent.accept_cycle,
             low_ver,
             high_ver,
             seen.hit,
             seen.rule_id,
             seen.prio,
             seen.action,
             (want == null) ? "miss" : want.describe(),
             (want == null) ? '0 : want.action
             ));
        // the port counters follow the result seen, so one wrong result
        // is reported once
        exp_low[C_FRAMES_IN]++;
        exp_high[C_FRAMES_IN]++;
        exp_low[C_BYTES_IN] += sent.length;
        exp_high[C_BYTES_IN] += sent.length;
        exp_low[seen.hit?C_HITS : C_MISSES]++;
        exp_high[seen.hit?C_HITS : C_MISSES]++;
        continue;
      end

      // counters of the chosen rule, and the order of later keys
      begin
        inv_rule rule;
        inv_counter counters[$];
        rule = candidates[chosen];
        floor_ver = first_ver[chosen];
        foreach (candidates[other]) begin
          if (result_is(seen, candidates[other]) && candidates[other] != null) begin
            bit known;
            known = 1'b0;
            foreach (counters[item]) if (counters[item] == candidates[other].counter) known = 1'b1;
            if (!known) counters.push_back(candidates[other].counter);
          end
        end
        foreach (counters[item]) begin
          counters[item].count_at(sent.length, counters.size() == 1, low_ver, high_ver);
          counters[item].log_hit(sent.accept_cycle, seen.result_cycle, sent.length,
                                 counters.size() == 1);
        end
        exp_low[C_FRAMES_IN]++;
        exp_high[C_FRAMES_IN]++;
        exp_low[C_BYTES_IN] += sent.length;
        exp_high[C_BYTES_IN] += sent.length;
        if (rule == null) begin
          exp_low[C_MISSES]++;
          exp_high[C_MISSES]++;
        end else begin
          exp_low[C_HITS]++;
          exp_high[C_HITS]++;
        end
      end
    end
    u_keys.accepted.delete();
    u_keys.results.delete();
  endfunction

  task automatic check_counters();
    logic [31:0] counts[NUM_COUNTERS];
    u_host.read_counters(0, counts);
    // the port counters are 32 bits wide and wrap
    for (int idx = 0; idx < NUM_COUNTERS; idx++) begin
      logic [31:0] offset;
      offset = counts[idx] - 32'(exp_low[idx]);
      check(longint'(offset) <= exp_high[idx] - exp_low[idx], $sformatf(
            "counter %0d = %0d, model %0d..%0d modulo 2^32", idx, counts[idx], exp_low[idx],
            exp_high[idx]));
    end
    check(
        32'(counts[C_HITS] + counts[C_MISSES]) == counts[C_FRAMES_IN], $sformatf(
        "hits %0d + misses %0d, keys in %0d", counts[C_HITS], counts[C_MISSES], counts[C_FRAMES_IN]
        ));
    note($sformatf(
         "keys %0d hits %0d misses %0d", counts[C_FRAMES_IN], counts[C_HITS], counts[C_MISSES]));
  endtask

  task automatic drain();
    while (!u_keys.idle()) @(posedge clk);
    u_host.wait_all(400000);
    repeat (RESULT_DELAY + 8) @(posedge clk);
  endtask

  // STATS_READ results against their windows, for reads completed before a
  // cycle up to which every key has been matched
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
    match_results();
    check_counters();
    check_reads(known_until);
    check(u_keys.errors == 0, "result outside reset rules");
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
  // Commands and keys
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


  task automatic set_profile(input int unsigned bank, input logic [NUM_FIELDS-1:0] field_en,
                             input int unsigned src_prefix, input int unsigned dst_prefix,
                             input logic [31:0] seed);
    inv_cmd_t   cmd;
    inv_cmd_rec rec;
    cmd                    = blank_cmd(CMD_PROFILE_SET);
    cmd.bank               = BANK_W'(bank);
    cmd.profile.field_en   = field_en;
    cmd.profile.src_prefix = 8'(src_prefix);
    cmd.profile.dst_prefix = 8'(dst_prefix);
    cmd.profile.seed       = seed;
    u_host.run_expect(cmd, ST_OK, rec);
  endtask

  task automatic setup_profiles();
    for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
      inv_profile_t profile;
      profile = standard_profile(bank);
      set_profile(bank, profile.field_en, profile.src_prefix, profile.dst_prefix, profile.seed);
    end
  endtask

  inv_stimulus stim;

  function automatic inv_action_t random_action();
    return stim.any_action();
  endfunction

  function automatic inv_key_t random_key();
    return stim.random_key();
  endfunction

  task automatic offer_key(input inv_key_t value, input int unsigned length);
    inv_key_item item;
    item = new();
    item.key    = value;
    item.meta   = next_meta;
    item.length = LEN_W'(length);
    next_meta++;
    u_keys.send(item);
  endtask

  task automatic stats_read(input int unsigned rule_id, input bit clear, output inv_cmd_rec rec);
    inv_cmd_t cmd;
    cmd = blank_cmd(CMD_STATS_READ);
    cmd.rule_id = RULE_ID_W'(rule_id);
    cmd.clear = clear;
    u_host.run(cmd, rec);
  endtask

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

  // appends to the caller's queues
  task automatic read_events(ref inv_evt_t events[$], ref longint seen[$]);
    logic [31:0] head;
    logic [31:0] rule;
    logic [31:0] info;
    longint done;
    forever begin
      u_host.reg_read_timed(REG_EVT_HEAD, head, done);
      if (!head[0]) break;
      u_host.reg_read(REG_EVT_RULE, rule);
      u_host.reg_read(REG_EVT_INFO, info);
      events.push_back('{kind: inv_evt_kind_e'(head[7:4]), rule_id: RULE_ID_W'(rule), info: info
                       });
      seen.push_back(done);
      u_host.reg_write(REG_EVT_POP, 32'h1);
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  `include "tb_dispatch.svh"
  `include "tb_fce_lookup_tests.svh"
  `include "tb_fce_lookup_corner_tests.svh"
  `include "tb_fce_lookup_spec.svh"
  `include "tb_fce_lookup_spec_age.svh"
  `include "tb_fce_lookup_wide.svh"

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  // test sequences
  `TB_TEST(smoke)
  `TB_TEST(worked_example)
  `TB_TEST(reserve_updates)
  `TB_TEST(lane_toggle)
  `TB_TEST(table_fill)
  `TB_TEST(random)
  `TB_TEST(counters_directed)
  `TB_TEST(reserved_action)
  `TB_TEST(evt_overflow)
  `TB_TEST(accept_rate)
  `TB_TEST(insert_load)
  `TB_TEST(credit_window)
  `TB_TEST(full_insert)
  `TB_TEST(reset_mid_traffic)
  `TB_TEST(register_map)
  `TB_TEST(reset_doorbell)

  // corner cases
  `TB_TEST(tie_order)
  `TB_TEST(bad_args)
  `TB_TEST(delete_in_flight)
  `TB_TEST(age_rules)

  // specification traces
  `TB_TEST(spec_counter_wrap)
  `TB_TEST(spec_command_fifo)
  `TB_TEST(spec_drain_read)
  `TB_TEST(spec_register_order)
  `TB_TEST(spec_aging_rules)
  `TB_TEST(spec_age_collision)
  `TB_TEST(spec_refused_insert)
  `TB_TEST(spec_age_stop)

  // wide key
  `TB_TEST(wide_line_rate)
  `TB_TEST(wide_prefixes)
  `TB_TEST(family_split)
  `TB_TEST(wide_fill)
  `TB_TEST(wide_tcam_update)

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    checks = 0;
    errors = 0;
    next_meta = 32'h100;
    next_rule_id = 1;
    reserve_watch = 1'b0;
    reserve_expect = 3;
    last_low = -1;
    irq_last = 1'b0;
    irq_rise = -1;
    stim = new(stream_seed(32'hBEEF_0001));
    rng = stim.rng;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("cycles=%d", watchdog_limit)) watchdog_limit = 6_000_000;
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
      // Reads after the last settle. Keys still unmatched are settled
      // first, so every read can be checked against its window.
      if (model.reads_left() != 0 && (u_keys.accepted.size() != 0 || !u_keys.idle())) settle();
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
    errors += u_host.errors + u_host.u_master.errors + u_keys.errors;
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
