// =============================================================================
// tb_fce_nic_tests.svh : test sequences of the nic testbench
// =============================================================================

// =============================================================================
// Rule helpers
// =============================================================================
typedef struct {
  inv_frame_spec_t spec;
  int unsigned     rule_id;
  int              unit;     // bank, -1 for ternary, -2 for none
  int unsigned     slot;
  inv_cmd_rec      rec;
} flow_t;

flow_t flow_pool[$];

// a flow whose L4 ports lie in the second beat, behind two tags or one and
// IPv4 options
function automatic inv_frame_spec_t deep_flow();
  inv_frame_spec_t spec;
  spec            = random_flow(0);
  spec.tags       = rng.chance(75) ? 2 : 1;
  spec.outer_tpid = rng.chance(50) ? TPID_STAG : TPID_CTAG;
  spec.outer_tci  = {3'(rng.next()), 1'b0, 12'(rng.below(8) + 1)};
  spec.inner_tci  = 16'(rng.next());
  spec.ip_options = (spec.tags == 2) ? 4 * int'(rng.range(6, 10)) : 4 * int'(rng.range(7, 10));
  return spec;
endfunction

// flows of the traffic, with deep headers in the paced tests
function automatic inv_frame_spec_t test_flow();
  if (deep_percent != 0 && rng.chance(deep_percent)) return deep_flow();
  return random_flow(30);
endfunction

// Paced tests spread the rx beats within their wire time, carry deep
// headers on half of the flows and check the pass latency throughout.
localparam int unsigned PACE_JITTER = 2;

task automatic start_paced();
  paced = 1'b1;
  deep_percent = 50;
  u_rx0.set_paced(1'b1, PACE_JITTER);
  u_rx1.set_paced(1'b1, PACE_JITTER);
  check_latency = 1'b1;
endtask

// a pass of the aging scan ends within P cycles of its tick
function automatic longint age_pass_bound();
  /* verilator no_inline_task */
  return longint'(AGE_PASS_FACTOR) * RULE_IDS;
endfunction

// the shortest tick that starts a pass at every tick
function automatic int unsigned age_tick_choice();
  /* verilator no_inline_task */
  return AGE_PASS_FACTOR * RULE_IDS;
endfunction

// frames per port of a test, shortened by +frames at the large points
function automatic int unsigned frames_or(int unsigned usual);
  /* verilator no_inline_task */
  int unsigned count;
  if (!$value$plusargs("frames=%d", count)) count = usual;
  return count;
endfunction

// the paced stimulus did what it claims on both ports
task automatic check_paced();
  check(u_rx0.idle_inside > 0 && u_rx1.idle_inside > 0, $sformatf(
        "paced sources left %0d and %0d idle cycles inside frames", u_rx0.idle_inside,
        u_rx1.idle_inside));
  check(deep_frames[0] > 0 && deep_frames[1] > 0, $sformatf(
        "%0d and %0d frames with L4 ports in the second beat", deep_frames[0], deep_frames[1]));
  note($sformatf("paced: %0d and %0d idle cycles inside frames, %0d and %0d deep frames",
                 u_rx0.idle_inside, u_rx1.idle_inside, deep_frames[0], deep_frames[1]));
endtask

// Rule IDs and slots are handed out from the top of their ranges down, so
// the upper bits of the rule ID and slot are exercised at every point. The
// fixed IDs and slots of the directed tests stay near the bottom.
function automatic int unsigned alloc_rule();
  int unsigned rule_id;
  rule_id = RULE_IDS - next_rule_id;
  next_rule_id++;
  if (next_rule_id >= RULE_IDS) next_rule_id = 1;
  return rule_id;
endfunction

function automatic int unsigned alloc_slot();
  int unsigned slot;
  slot = TCAM_ENTRIES - 1 - next_slot;
  next_slot = (next_slot + 1) % TCAM_ENTRIES;
  return slot;
endfunction

// one rule for a flow: in a bank, or in the ternary table with a mask
// chosen among the 5-tuple, the destination /16 and all fields but in_port
task automatic add_flow_rule(input inv_frame_spec_t spec, input int unit, input inv_action_t action,
                             input int unsigned prio, output flow_t flow);
  inv_cmd_rec rec;
  inv_key_t   key;
  key = key_of(spec, 0);
  flow.spec    = spec;
  flow.unit    = unit;
  flow.rule_id = alloc_rule();
  flow.slot    = 0;
  if (unit >= 0) begin
    exact_insert(unit, key, flow.rule_id, prio, action, 0, rec);
    flow.rec = rec;
  end else begin
    inv_key_t mask;
    case (rng.below(
        3
    ))
      0:
      mask = field_mask(
          fields(
              '{FLD_ETH_TYPE, FLD_IP_SRC, FLD_IP_DST, FLD_IP_PROTO, FLD_L4_SRC, FLD_L4_DST}
          ),
          V4_PREFIX + 32,
          V4_PREFIX + 32
      );
      1: mask = field_mask(fields('{FLD_ETH_TYPE, FLD_IP_DST}), 0, V4_PREFIX + 16);
      default: begin
        mask = full_mask();
        mask.in_port = '0;
      end
    endcase
    flow.slot = alloc_slot();
    tcam_write(flow.slot, key, mask, flow.rule_id, prio, action, 1'b0, 0, rec);
    flow.rec = rec;
  end
endtask

// a pool of flows with rules spread over the banks and the ternary table
task automatic install_flows(input int unsigned count, input bit allow_push,
                             input int unsigned tcam_percent);
  for (int idx = 0; idx < int'(count); idx++) begin
    flow_t flow;
    int unit;
    unit = rng.chance(tcam_percent) ? -1 : int'(rng.below(NUM_BANKS));
    add_flow_rule(test_flow(), unit, random_action(allow_push), 1 + rng.below(1000), flow);
    flow_pool.push_back(flow);
    if (u_host.outstanding.size() > 4) u_host.wait_all(100000);
  end
  u_host.wait_all(100000);
endtask

// counters of every rule that was installed
task automatic check_flow_stats();
  foreach (flow_pool[idx]) begin
    if (flow_pool[idx].unit != -2 && flow_pool[idx].rec != null && flow_pool[idx].rec.done &&
          flow_pool[idx].rec.status == ST_OK) begin
      check_stats(flow_pool[idx].rule_id);
    end
  end
endtask

// frames from the pool, with unknown flows mixed in, back to back
task automatic offer_traffic(input int unsigned port, input int unsigned count,
                             input int unsigned lengths[$], input int unsigned miss_percent);
  for (int idx = 0; idx < int'(count); idx++) begin
    inv_frame_spec_t spec;
    if (flow_pool.size() == 0 || rng.chance(miss_percent)) spec = test_flow();
    else spec = flow_pool[rng.below(flow_pool.size())].spec;
    spec.length = int'(lengths[rng.below(lengths.size())]);
    send_frame(make_frame(port, spec));
  end
endtask

task automatic print_latency();
  for (int port = 0; port < 2; port++) begin
    check(latency_count[port] > 0, $sformatf("port %0d: no latency measured", port));
    $display("port %0d latency=%0d over %0d frames", port, latency_ref[port], latency_count[port]);
  end
endtask

// =============================================================================
// Events and timed commands
// =============================================================================
// An event was offered before the read that returned it and after the start
// of the last read that found the queue empty, less a margin for the queue.
localparam int unsigned EVENT_MARGIN = 4;

typedef struct {
  inv_evt_t entry;
  longint   seen;
  longint   after;
} evt_log_t;

evt_log_t evt_log[$];
longint   evt_empty_read = 0;

task automatic poll_events();
  logic [31:0] head;
  logic [31:0] rule;
  logic [31:0] info;
  longint start;
  longint done;
  forever begin
    start = cycle;
    u_host.reg_read_timed(REG_EVT_HEAD, head, done);
    if (!head[0]) begin
      evt_empty_read = start - EVENT_MARGIN;
      break;
    end
    u_host.reg_read(REG_EVT_RULE, rule);
    u_host.reg_read(REG_EVT_INFO, info);
    evt_log.push_back('{
                      entry: '{kind: inv_evt_kind_e'(head[7:4]), rule_id: RULE_ID_W'(rule), info: info},
                      seen: done,
                      after: evt_empty_read
                      });
    u_host.reg_write(REG_EVT_POP, 32'h1);
  end
endtask

function automatic int find_event(int unsigned rule_id);
  foreach (evt_log[idx]) if (evt_log[idx].entry.rule_id == rule_id) return idx;
  return -1;
endfunction

// poll until the rule's event is in, or the cycle passes the deadline
task automatic wait_event(input int unsigned rule_id, input longint deadline,
                          input int unsigned poll);
  while (find_event(rule_id) < 0 && cycle <= deadline) begin
    poll_events();
    if (find_event(rule_id) < 0) repeat (poll) @(posedge clk);
  end
endtask

// A rule with timeout T that is never hit, inserted with the tick already
// set, offers its event between (T - 1) x tick - P and T x tick + P cycles
// after its completion. The completion lies between the doorbell's accept
// and the poll that read it, so only a certain violation fails.
function automatic void check_expiry_window(int unsigned rule_id, int unsigned timeout,
                                            inv_cmd_rec rec, longint tick);
  int idx;
  longint lower;
  longint upper;
  lower = longint'(timeout - 1) * tick - age_pass_bound();
  upper = longint'(timeout) * tick + age_pass_bound();
  idx   = find_event(rule_id);
  if (idx < 0) begin
    fail($sformatf("rule %0d with timeout %0d never expired, inserted at %0d, tick %0d", rule_id,
                   timeout, rec.done_cycle, tick));
    return;
  end
  check(evt_log[idx].seen - rec.accept_cycle >= lower && evt_log[idx].after - rec.done_cycle <= upper,
        $sformatf(
        "rule %0d timeout %0d expired %0d to %0d cycles after its insert, window %0d to %0d",
        rule_id,
        timeout,
        evt_log[idx].after - rec.done_cycle,
        evt_log[idx].seen - rec.accept_cycle,
        lower,
        upper
        ));
  note($sformatf("rule %0d timeout %0d expired %0d cycles after its insert, window %0d to %0d",
                 rule_id, timeout, evt_log[idx].seen - rec.done_cycle, lower, upper));
endfunction

// a ternary rule no frame hits, with an idle timeout
task automatic idle_rule(input int unsigned slot, input int unsigned rule_id,
                         input int unsigned timeout, output inv_cmd_rec rec);
  inv_cmd_t cmd;
  cmd = blank_cmd(CMD_TCAM_WRITE);
  cmd.slot = TSLOT_W'(slot);
  cmd.key = key_of(random_flow(0), 0);
  cmd.mask = full_mask();
  cmd.rule_id = RULE_ID_W'(rule_id);
  cmd.prio = 1;
  cmd.action = forward_to(9);
  cmd.timeout = TIMEOUT_W'(timeout);
  u_host.run_expect(cmd, ST_OK, rec);
endtask

// completion time of a command from the rise of irq_o, with only the cpl
// cause enabled and no other command in the queue
task automatic timed_stats_read(input int unsigned rule_id, input bit clear, output inv_cmd_rec rec,
                                output longint latency);
  stats_read(rule_id, clear, rec);
  if (irq_rise >= rec.response_cycle && irq_rise <= rec.done_cycle) begin
    latency = irq_rise - rec.response_cycle;
  end else begin
    latency = rec.done_cycle - rec.response_cycle;
    fail($sformatf("STATS_READ of rule %0d raised no irq_o edge", rule_id));
  end
  check(rec.done && rec.status == ST_OK && latency <= STATS_READ_BOUND + IRQ_DELAY, $sformatf(
        "STATS_READ of rule %0d: %s, posted %0d cycles after its doorbell response, bound %0d",
        rule_id, rec.status.name(), latency, STATS_READ_BOUND));
endtask

// first rise of irq_o from one cycle to another, -1 if none
function automatic longint rise_within(longint from, longint up_to);
  foreach (irq_rises[idx]) if (irq_rises[idx] >= from && irq_rises[idx] <= up_to) return irq_rises[idx];
  return -1;
endfunction

// one frame of each pool flow every few hundred cycles, so hot rules stay
// hit while the ports are otherwise idle
task automatic keep_alive(ref bit enable);
  while (enable) begin
    foreach (flow_pool[idx]) begin
      inv_frame_spec_t spec;
      spec = flow_pool[idx].spec;
      spec.length = 64;
      send_frame(make_frame(0, spec));
      send_frame(make_frame(1, spec));
    end
    repeat (400) @(posedge clk);
  end
endtask

// frames from the pool at line rate on both ports until stop is set
task automatic stream_traffic(ref bit stop, input int unsigned lengths[$]);
  while (!stop) begin
    offer_traffic(0, 64, lengths, 0);
    offer_traffic(1, 64, lengths, 0);
    while (!stop && u_rx0.pending.size() > 32) @(posedge clk);
  end
  wait_sources();
endtask

// =============================================================================
// smoke
// =============================================================================
task automatic test_smoke();
  inv_cmd_rec rec;
  logic [31:0] value;
  int unsigned accepted;
  logic [1:0] resp;
  start_up();

  // identity and build
  reg_check(REG_ID, ID_READ, "ID");
  reg_check(REG_CONFIG, {
            15'h0,
            1'b0,
            4'(TCAM_SLICE_BITS),
            4'($clog2(TCAM_ENTRIES)),
            4'($clog2(BANK_ENTRIES)),
            4'(NUM_BANKS)
            }, "CONFIG");
  reg_check(REG_MISS_CFG, 32'h0100_0100, "MISS_CFG reset");
  reg_check(REG_TOKEN_CFG0, 32'h0008_0010, "TOKEN_CFG0 reset");
  reg_check(REG_RESERVE, 32'h3, "RESERVE reset");
  u_host.u_master.read_resp(12'h034, value, resp);
  check(resp == 2'b10 && value == 0, "unmapped read must give SLVERR and 0");
  u_host.u_master.write_resp(12'h180, 32'hFFFF_FFFF, resp);
  check(resp == 2'b10, "unmapped write must give SLVERR");
  u_host.check_idle_queues();

  // a few rules and frames
  setup_profiles();
  install_flows(8, 1'b1, 30);
  offer_traffic(0, 20, '{60, 64, 65, 128, 200}, 20);
  offer_traffic(1, 20, '{60, 61, 100, 300}, 20);
  settle();
  check_flow_stats();

  // a doorbell into a full command FIFO: completions are left in their
  // queue so commands stop starting, then the FIFO fills
  u_host.poll_enable = 1'b0;
  accepted = 0;
  for (int idx = 0; idx < 40; idx++) begin
    u_host.reg_read(REG_STATUS, value);
    if (value[STATUS_CMD_FULL]) break;
    u_host.issue(blank_cmd(CMD_NOP), rec, resp);
    check(resp == 2'b00, $sformatf("doorbell %0d refused before cmd_full", idx));
    accepted++;
    repeat (20) @(posedge clk);
  end
  check(accepted == 16 + 8 || accepted == 16 + 9, $sformatf(
        "%0d doorbells accepted before cmd_full, 24 or 25 expected", accepted));
  u_host.reg_read(REG_STATUS, value);
  check(value[STATUS_CPL_LEVEL+:5] == 16, $sformatf(
        "cpl_level %0d, 16 expected", value[STATUS_CPL_LEVEL+:5]));
  u_host.reg_write(REG_IRQ_ENABLE, 32'h4);
  u_host.issue(blank_cmd(CMD_NOP), rec, resp);
  check(resp == 2'b10, "doorbell with the FIFO full must get SLVERR");
  reg_check(REG_DB_REFUSED, 32'h1, "DB_REFUSED");
  reg_check(REG_ERROR, 32'h1, "ERROR.doorbell_full");
  repeat (4) @(posedge clk);
  check(irq == 1'b1, "irq_o low with the error cause enabled");
  u_host.reg_write(REG_ERROR, 32'h1);
  reg_check(REG_ERROR, 32'h0, "ERROR after write one to clear");
  repeat (4) @(posedge clk);
  check(irq == 1'b0, "irq_o high after the error was cleared");
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1);
  repeat (4) @(posedge clk);
  check(irq == 1'b1, "irq_o low with completions queued and the cpl cause enabled");
  u_host.poll_enable = 1'b1;
  u_host.wait_all(20000);
  u_host.reg_read(REG_STATUS, value);
  check(value[STATUS_CPL_LEVEL+:5] == 0 && !value[STATUS_CMD_BUSY], $sformatf(
        "STATUS %h after every completion was taken", value));
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);
  settle();
  check(u_host.stale_checks > 0,
        "the completion data registers were never read empty after a completion with data");
endtask

// =============================================================================
// line_rate
// =============================================================================
task automatic test_line_rate();
  int unsigned count;
  int unsigned first_future;
  int unsigned lengths[$];
  bit traffic_done;
  if (!$value$plusargs("frames=%d", count)) count = 3000;
  lengths = paced ? '{60, 64, 65, 129} : '{60, 61, 64, 65};
  start_up();
  setup_profiles();
  install_flows(6 * NUM_BANKS + 8, 1'b1, 25);
  check_latency = 1'b1;

  // flows that the traffic carries before their rules are inserted
  first_future  = flow_pool.size();
  for (int idx = 0; idx < int'(count * 4 / 500) + 2; idx++) begin
    flow_t flow;
    flow.spec = test_flow();
    flow.unit = -2;
    flow.rule_id = 0;
    flow.rec = null;
    flow_pool.push_back(flow);
  end

  traffic_done = 1'b0;
  fork
    begin
      offer_traffic(0, count, lengths, 5);
      offer_traffic(1, count, lengths, 5);
      wait_sources();
      traffic_done = 1'b1;
    end
    begin
      // one insert every 500 cycles
      int unsigned next;
      next = first_future;
      while (!traffic_done && next < flow_pool.size()) begin
        flow_t  flow;
        longint start;
        start = cycle;
        add_flow_rule(flow_pool[next].spec, int'(rng.below(NUM_BANKS)), random_action(1'b1),
                      1 + rng.below(1000), flow);
        flow_pool[next] = flow;
        next++;
        while (cycle - start < 500 && !traffic_done) @(posedge clk);
      end
    end
  join
  settle();
  print_latency();
  check_flow_stats();
  check_units_hit();
endtask

// every exact bank and the ternary table hold a rule that frames hit
task automatic check_units_hit();
  for (int unit = -1; unit < int'(NUM_BANKS); unit++) begin
    longint unsigned packets;
    packets = 0;
    foreach (flow_pool[idx]) begin
      if (flow_pool[idx].unit == unit && flow_pool[idx].rec != null &&
          flow_pool[idx].rec.done && flow_pool[idx].rec.status == ST_OK) begin
        inv_counter counter;
        counter = model.counter_of(flow_pool[idx].rule_id);
        packets += counter.packets_low;
      end
    end
    check(packets > 0, $sformatf("no frame hit a rule of unit %0d (-1 is the ternary table)", unit));
  end
endtask

// =============================================================================
// accounting
// =============================================================================
task automatic test_accounting();
  inv_action_t action;
  flow_t flow;
  start_up();
  setup_profiles();
  install_flows(4 * NUM_BANKS, 1'b1, 25);

  // one rule of each disposition
  action = forward_to(3);
  action.kind = ACT_DROP;
  add_flow_rule(random_flow(0), 0, action, 2000, flow);
  flow_pool.push_back(flow);
  action = random_action(1'b0);
  action.kind = ACT_TO_HOST;
  add_flow_rule(random_flow(0), -1, action, 2000, flow);
  flow_pool.push_back(flow);
  action = forward_to(5);
  action.dec_ttl = 1'b1;
  add_flow_rule(random_flow(0), -1, action, 2000, flow);
  flow.spec.ttl = 8'd1;
  flow_pool.push_back(flow);
  u_host.wait_all(10000);

  // misses delivered on port 0 and dropped on port 1
  set_miss_cfg(1'b1, 8'd7, 1'b0, 8'd9);
  set_tokens(0, 1, 8);
  set_tokens(1, 1, 8);
  tokens_ample[0] = 1'b0;
  tokens_ample[1] = 1'b0;
  for (int port = 0; port < 2; port++) begin
    for (int idx = 0; idx < int'(frames_or(300)); idx++) begin
      inv_frame frame;
      inv_frame_spec_t spec;
      spec = rng.chance(25) ? test_flow() : flow_pool[rng.below(flow_pool.size())].spec;
      spec.length = 60 + rng.below(200);
      frame = make_frame(port, spec);
      case (rng.below(
          20
      ))
        0: frame.data = frame.data[0:rng.below(59)];
        1: frame.mac_error = 1'b1;
        default: ;
      endcase
      send_frame(frame);
    end
  end
  settle();
  check_flow_stats();

  // slower misses with tokens to spare: every record must arrive
  set_tokens(0, TOKEN_ROOM_PERIOD, 8);
  set_tokens(1, TOKEN_ROOM_PERIOD, 8);
  for (int idx = 0; idx < 40; idx++) begin
    inv_frame frame;
    inv_frame_spec_t spec;
    spec = test_flow();
    spec.length = 60 + rng.below(100);
    frame = make_frame(idx % 2, spec);
    frame.gap = 30;
    send_frame(frame);
  end
  settle();
endtask

// =============================================================================
// drops
// =============================================================================
task automatic test_drops();
  start_up();
  setup_profiles();
  install_flows(4 * NUM_BANKS, 1'b1, 25);
  u_tx0.set_ready_percent(8);
  u_tx1.set_ready_percent(40);
  allow_out_full[0] = 1'b1;
  allow_out_full[1] = 1'b1;
  for (int port = 0; port < 2; port++) begin
    for (int idx = 0; idx < 600; idx++) begin
      inv_frame frame;
      inv_frame_spec_t spec;
      spec = flow_pool[rng.below(flow_pool.size())].spec;
      spec.length = rng.chance(50) ? 60 + rng.below(8) : 64 + rng.below(1500);
      frame = make_frame(port, spec);
      case (rng.below(
          12
      ))
        // runts of one beat
        0: frame.data = frame.data[0:rng.below(59)];
        // MAC errors, short and long
        1: frame.mac_error = 1'b1;
        2: begin
          spec.length = 200 + rng.below(1200);
          frame = make_frame(port, spec);
          frame.mac_error = 1'b1;
        end
        // a runt with a MAC error counts as a MAC error
        3: begin
          frame.data = frame.data[0:20];
          frame.mac_error = 1'b1;
        end
        default: ;
      endcase
      send_frame(frame);
    end
  end
  wait_sources();
  settle();
  check(exp_high[0][C_OUT_FULL] > 0, "backpressure caused no output-full drop");
  check_flow_stats();
endtask

// =============================================================================
// parse_directed
// =============================================================================
function automatic void directed_frames(ref inv_frame list[$]);
  inv_frame_spec_t spec;
  inv_frame frame;
  int unsigned variant;
  variant = 0;

  // options push the L4 ports into the second beat
  for (int tags = 0; tags <= 2; tags++) begin
    for (int options = 0; options <= 40; options += 20) begin
      spec = default_spec();
      spec.eth_src = 48'h0200_0000_0100 + variant++;
      spec.tags = tags;
      spec.outer_tpid = (tags == 2) ? TPID_STAG : TPID_CTAG;
      spec.outer_tci = 16'hA00 + 16'(tags);
      spec.inner_tci = 16'h0123;
      spec.ip_options = options;
      spec.proto = (options == 20) ? PROTO_UDP : PROTO_TCP;
      spec.l4_src = 16'h1000 + 16'(options);
      spec.l4_dst = 16'h2000 + 16'(tags);
      spec.length = 60 + 4 * tags + options;
      list.push_back(make_frame(variant % 2, spec));
    end
  end

  // three tags: eth_type is the third TPID, not IPv4
  spec = default_spec();
  spec.eth_src = 48'h0200_0000_0200;
  spec.tags = 2;
  spec.ether_type = TPID_CTAG;
  spec.ipv4 = 1'b0;
  spec.length = 80;
  list.push_back(make_frame(0, spec));

  // fragments: first, middle, last
  for (int part = 0; part < 3; part++) begin
    spec = default_spec();
    spec.eth_src = 48'h0200_0000_0300 + part;
    spec.more_fragments = (part < 2);
    spec.frag_offset = (part == 0) ? 0 : 13'(100 * part);
    spec.proto = (part == 1) ? PROTO_UDP : PROTO_TCP;
    spec.length = 90;
    list.push_back(make_frame(part % 2, spec));
  end

  // ICMP type and code
  spec = default_spec();
  spec.eth_src = 48'h0200_0000_0400;
  spec.proto = PROTO_ICMP;
  spec.l4_src = 16'd8;
  spec.l4_dst = 16'd0;
  list.push_back(make_frame(0, spec));
  spec.eth_src = 48'h0200_0000_0401;
  spec.l4_src = 16'd3;
  spec.l4_dst = 16'd1;
  spec.tags = 1;
  spec.outer_tci = 16'hE005;
  list.push_back(make_frame(1, spec));

  // other EtherTypes
  spec = default_spec();
  spec.eth_src = 48'h0200_0000_0500;
  spec.ipv4 = 1'b0;
  spec.ether_type = 16'h0806;
  list.push_back(make_frame(0, spec));
  spec.eth_src = 48'h0200_0000_0501;
  spec.ether_type = 16'h86DD;
  spec.tags = 1;
  list.push_back(make_frame(1, spec));

  // malformed: version 6 behind 0x0800
  spec = default_spec();
  spec.eth_src = 48'h0200_0000_0600;
  frame = make_frame(0, spec);
  frame.data[14] = 8'h65;
  list.push_back(frame);
  // IHL below 5
  spec.eth_src = 48'h0200_0000_0601;
  frame = make_frame(1, spec);
  frame.data[14] = 8'h44;
  list.push_back(frame);
  // IPv4 header cut by the frame end: IHL 15 in a 60-byte frame
  spec.eth_src = 48'h0200_0000_0602;
  spec.tags = 2;
  frame = make_frame(0, spec);
  frame.data = frame.data[0:59];
  frame.data[22] = 8'h4F;
  list.push_back(frame);
  // TCP, UDP and ICMP headers cut by the frame end
  for (int proto = 0; proto < 3; proto++) begin
    spec = default_spec();
    spec.eth_src = 48'h0200_0000_0610 + proto;
    spec.tags = 2;
    spec.ip_options = 40;
    spec.proto = (proto == 0) ? PROTO_TCP : (proto == 1) ? PROTO_UDP : PROTO_ICMP;
    frame = make_frame(proto % 2, spec);
    // L4 starts at 82
    frame.data = frame.data[0:((proto==0)?100 : (proto==1)?88 : 84)];
    list.push_back(frame);
  end
  // the deepest field: TCP ending exactly at byte 101
  spec = default_spec();
  spec.eth_src = 48'h0200_0000_0620;
  spec.tags = 2;
  spec.ip_options = 40;
  frame = make_frame(1, spec);
  frame.data = frame.data[0:101];
  list.push_back(frame);
  // minimum frame, untagged TCP
  spec = default_spec();
  spec.eth_src = 48'h0200_0000_0700;
  spec.length = 60;
  list.push_back(make_frame(0, spec));
endfunction

task automatic test_parse_directed();
  inv_frame   list  [$];
  inv_frame   copies[$];
  inv_cmd_rec rec;
  start_up();
  setup_profiles();
  set_tokens(0, TOKEN_ROOM_PERIOD, 8);
  set_tokens(1, TOKEN_ROOM_PERIOD, 8);
  set_miss_cfg(1'b1, 8'd1, 1'b1, 8'd2);

  // every frame misses: its record carries the key as parsed
  directed_frames(list);
  foreach (list[idx]) begin
    list[idx].gap = 24;
    send_frame(list[idx]);
  end
  settle();
  check(exc_total[0] + exc_total[1] == list.size(), $sformatf(
        "%0d records for %0d missed frames", exc_total[0] + exc_total[1], list.size()));

  // then each frame hits a ternary rule on its own full key
  foreach (list[idx]) begin
    inv_parse_t parsed;
    parsed = parse_frame(list[idx].data, list[idx].port);
    tcam_write(idx % TCAM_ENTRIES, parsed.key, full_mask(), 1000 + idx, 10 + idx, forward_to(idx),
               1'b0, 0, rec);
    if (u_host.outstanding.size() > 4) u_host.wait_all(100000);
  end
  u_host.wait_all(100000);
  foreach (list[idx]) begin
    inv_frame frame;
    frame = raw_frame(list[idx].port, list[idx].data);
    frame.gap = 24;
    send_frame(frame);
    copies.push_back(frame);
  end
  settle();
  foreach (list[idx]) check_stats(1000 + idx);
endtask

// =============================================================================
// rewrite
// =============================================================================
task automatic test_rewrite();
  inv_frame_spec_t shapes[$];
  inv_action_t actions[$];
  inv_action_t action;
  inv_frame_spec_t spec;
  int unsigned cases;
  inv_cmd_rec rec;
  start_up();
  setup_profiles();
  set_tokens(0, TOKEN_ROOM_PERIOD, 8);
  set_tokens(1, TOKEN_ROOM_PERIOD, 8);
  // every input has correct checksums, so every output must as well
  check_checksums = 1'b1;

  // frame shapes
  spec = default_spec();
  spec.length = 100;
  shapes.push_back(spec);  // TCP
  spec.proto = PROTO_UDP;
  shapes.push_back(spec);  // UDP
  spec.udp_zero_check = 1'b1;
  shapes.push_back(spec);  // UDP without checksum
  spec = default_spec();
  spec.tags = 1;
  spec.outer_tci = 16'h2064;
  spec.ip_options = 12;
  shapes.push_back(spec);  // tagged TCP with options
  spec.tags = 2;
  spec.outer_tpid = TPID_STAG;
  spec.proto = PROTO_UDP;
  shapes.push_back(spec);  // two tags, UDP
  spec = default_spec();
  spec.proto = PROTO_ICMP;
  spec.l4_src = 8;
  shapes.push_back(spec);  // ICMP
  spec = default_spec();
  spec.more_fragments = 1'b1;
  spec.length = 120;
  shapes.push_back(spec);  // first fragment
  spec.frag_offset = 13'd64;
  shapes.push_back(spec);  // later fragment
  spec = default_spec();
  spec.ipv4 = 1'b0;
  spec.ether_type = 16'h0806;
  spec.tags = 1;
  shapes.push_back(spec);  // ARP, tagged
  spec = default_spec();
  spec.ttl = 8'd1;
  shapes.push_back(spec);  // TTL of one
  spec.ttl = 8'd0;
  shapes.push_back(spec);  // TTL of zero
  spec = default_spec();
  spec.ttl = 8'd2;
  spec.length = 60;
  shapes.push_back(spec);  // TTL of two, minimum frame
  if (paced) begin
    spec = default_spec();
    spec.tags = 2;
    spec.outer_tpid = TPID_STAG;
    spec.outer_tci = 16'h6007;
    spec.inner_tci = 16'h0042;
    spec.ip_options = 40;
    spec.length = 160;
    shapes.push_back(spec);  // two tags, 40 bytes of options, TCP
    spec.proto = PROTO_UDP;
    spec.ip_options = 24;
    spec.length = 130;
    shapes.push_back(spec);  // two tags, 24 bytes of options, UDP
    spec = default_spec();
    spec.tags = 1;
    spec.outer_tci = 16'h0FFE;
    spec.ip_options = 36;
    spec.ttl = 8'd1;
    spec.length = 120;
    shapes.push_back(spec);  // one tag, options, TTL of one
  end

  // one action per rewrite, then combinations
  action = forward_to(10);
  action.set_eth_src = 1'b1;
  action.eth_src = 48'h0A0B_0C0D_0E0F;
  actions.push_back(action);
  action = forward_to(11);
  action.set_eth_dst = 1'b1;
  action.eth_dst = 48'h1A1B_1C1D_1E1F;
  actions.push_back(action);
  action = forward_to(12);
  action.set_ip_src = 1'b1;
  action.ip_src = 32'hC0A8_0102;
  actions.push_back(action);
  action = forward_to(13);
  action.set_ip_dst = 1'b1;
  action.ip_dst = 32'hAC10_FFFE;
  actions.push_back(action);
  action = forward_to(14);
  action.set_dscp = 1'b1;
  action.dscp = 6'd46;
  actions.push_back(action);
  action = forward_to(15);
  action.set_l4_src = 1'b1;
  action.l4_src = 16'hFFFF;
  actions.push_back(action);
  action = forward_to(16);
  action.set_l4_dst = 1'b1;
  action.l4_dst = 16'h0000;
  actions.push_back(action);
  action = forward_to(17);
  action.dec_ttl = 1'b1;
  actions.push_back(action);
  action = forward_to(18);
  action.vlan_op = VLAN_SET;
  action.vlan_tci = 16'hB00F;
  actions.push_back(action);
  action = forward_to(19);
  action.vlan_op = VLAN_PUSH;
  action.vlan_tci = 16'h4321;
  actions.push_back(action);
  action = forward_to(20);
  action.vlan_op = VLAN_POP;
  actions.push_back(action);
  action = forward_to(21);
  action.set_eth_src = 1'b1;
  action.set_eth_dst = 1'b1;
  action.set_ip_src = 1'b1;
  action.set_ip_dst = 1'b1;
  action.set_dscp = 1'b1;
  action.set_l4_src = 1'b1;
  action.set_l4_dst = 1'b1;
  action.dec_ttl = 1'b1;
  action.vlan_op = VLAN_PUSH;
  action.eth_src = 48'h0200_AAAA_BBBB;
  action.eth_dst = 48'h0200_CCCC_DDDD;
  action.ip_src = 32'h0102_0304;
  action.ip_dst = 32'h0506_0708;
  action.dscp = 6'h3F;
  action.l4_src = 16'd443;
  action.l4_dst = 16'd8443;
  action.vlan_tci = 16'hFFFF;
  actions.push_back(action);
  action.kind = ACT_TO_HOST;
  action.vlan_op = VLAN_POP;
  actions.push_back(action);

  // every shape with every action, one ternary rule each, in rounds that
  // fit the table
  cases = 0;
  foreach (shapes[shape]) begin
    foreach (actions[act]) begin
      inv_parse_t parsed;
      inv_frame   frame;
      spec = shapes[shape];
      spec.eth_src = 48'h0200_0000_0000 + 48'(cases);
      frame = make_frame(cases % 2, spec);
      parsed = parse_frame(frame.data, frame.port);
      tcam_write(cases % TCAM_ENTRIES, parsed.key, full_mask(), 1 + cases, 1, actions[act], 1'b0, 0,
                 rec);
      // the frame goes once its rule is in
      u_host.wait_all(100000);
      check(rec.status == ST_OK, $sformatf("rewrite rule %0d: %s", cases, rec.status.name()));
      frame.gap = 24;
      send_frame(frame);
      cases++;
      if (cases % TCAM_ENTRIES == 0) begin
        settle();
        for (int slot = 0; slot < int'(TCAM_ENTRIES); slot++) begin
          inv_cmd_t cmd;
          cmd = blank_cmd(CMD_TCAM_DELETE);
          cmd.slot = TSLOT_W'(slot);
          u_host.send(cmd, rec);
          if (u_host.outstanding.size() > 4) u_host.wait_all(100000);
        end
        u_host.wait_all(100000);
      end
    end
  end
  settle();
  note($sformatf("%0d rewrite cases", cases));
endtask

// =============================================================================
// exc_both_ports
// =============================================================================
task automatic test_exc_both_ports();
  start_up();
  setup_profiles();
  set_tokens(0, TOKEN_ROOM_PERIOD, 8);
  set_tokens(1, TOKEN_ROOM_PERIOD, 8);
  for (int idx = 0; idx < 60; idx++) begin
    inv_frame_spec_t spec;
    inv_frame pair[2];
    spec = random_flow(30);
    spec.length = (idx % 3 == 0) ? 60 : (idx % 3 == 1) ? 100 + rng.below(100) : 400;
    for (int port = 0; port < 2; port++) begin
      pair[port] = make_frame(port, spec);
      pair[port].gap = 30;
      pair[port].burst = 1'b1;
    end
    // both ports' frames start in the same cycle
    wait_sources();
    send_frame(pair[0]);
    send_frame(pair[1]);
    wait_sources();
    check(pair[0].first_cycle == pair[1].first_cycle, "pair did not start in one cycle");
  end
  settle();
  check(exc_total[0] == 60 && exc_total[1] == 60, $sformatf(
        "records %0d and %0d, 60 each expected", exc_total[0], exc_total[1]));
endtask

// =============================================================================
// exc_burst
// =============================================================================
task automatic burst_of_misses(input int unsigned port, input int unsigned count,
                               output longint first, output longint last);
  inv_frame burst[$];
  for (int idx = 0; idx < int'(count); idx++) begin
    inv_frame_spec_t spec;
    spec = random_flow(0);
    spec.length = 60;
    burst.push_back(make_frame(port, spec));
    send_frame(burst[idx]);
  end
  wait_sources();
  first = burst[0].first_cycle;
  last  = burst[count-1].first_cycle;
endtask

task automatic exc_counts(input int unsigned port, output longint sent, output longint refused);
  logic [31:0] counts[NUM_COUNTERS];
  u_host.read_counters(port, counts);
  sent = counts[C_EXC_SENT];
  refused = counts[C_EXC_REF];
endtask

task automatic test_exc_burst();
  longint first;
  longint last;
  longint sent;
  longint refused;
  longint sent_before;
  longint refused_before;
  localparam int unsigned PERIOD = 50;
  localparam int unsigned BURST = 4;
  start_up();
  setup_profiles();

  // a burst of misses drains the bucket, then it refills at its period
  set_tokens(0, PERIOD, BURST);
  set_tokens(1, 0, 0);
  tokens_ample[0] = 1'b0;
  burst_of_misses(0, 30, first, last);
  settle();
  exc_counts(0, sent, refused);
  check(sent + refused == 30, $sformatf("sent %0d + refused %0d, 30 records offered", sent, refused
        ));
  check(sent >= BURST && sent <= BURST + (last - first + PASS_SLACK) / PERIOD + 1, $sformatf(
        "%0d records sent in %0d cycles, bucket %0d, period %0d", sent, last - first, BURST, PERIOD
        ));
  note($sformatf("first burst: %0d sent, %0d refused", sent, refused));

  // after a long idle the bucket is full again
  repeat (PERIOD * (BURST + 2)) @(posedge clk);
  sent_before = sent;
  refused_before = refused;
  burst_of_misses(0, 12, first, last);
  settle();
  exc_counts(0, sent, refused);
  check(
      sent - sent_before >= BURST && sent - sent_before <= BURST + (last - first + PASS_SLACK) / PERIOD + 1,
      $sformatf("second burst: %0d sent", sent - sent_before));

  // a burst size of zero refuses every record
  burst_of_misses(1, 10, first, last);
  settle();
  exc_counts(1, sent, refused);
  check(sent == 0 && refused == 10, $sformatf(
        "port 1 with no bucket: %0d sent %0d refused", sent, refused));

  // rewriting TOKEN_CFG fills the bucket
  burst_of_misses(0, 10, first, last);
  repeat (200) @(posedge clk);
  set_tokens(0, 10000, BURST);
  tokens_ample[0] = 1'b0;
  exc_counts(0, sent_before, refused_before);
  burst_of_misses(0, 10, first, last);
  settle();
  exc_counts(0, sent, refused);
  check(sent - sent_before == BURST, $sformatf(
        "%0d records after TOKEN_CFG write, bucket of %0d", sent - sent_before, BURST));
endtask

// =============================================================================
// late_burst
// =============================================================================
task automatic test_late_burst();
  flow_t flow;
  inv_cmd_rec rec;
  inv_cmd_t cmd;
  logic [31:0] counts[NUM_COUNTERS];
  start_up();
  setup_profiles();

  // rules that push a tag, each with its own queue
  for (int idx = 0; idx < 16; idx++) begin
    inv_action_t action;
    action = forward_to(100 + idx);
    action.vlan_op = VLAN_PUSH;
    action.vlan_tci = 16'(idx);
    add_flow_rule(random_flow(0), -1, action, 100 + idx, flow);
    flow_pool.push_back(flow);
  end
  u_host.wait_all(10000);

  // one-beat frames in every cycle on both ports
  allow_late[0] = 1'b1;
  allow_late[1] = 1'b1;
  for (int round = 0; round < 6; round++) begin
    for (int port = 0; port < 2; port++) begin
      for (int idx = 0; idx < 40; idx++) begin
        inv_frame frame;
        inv_frame_spec_t spec;
        spec = flow_pool[(idx+round)%flow_pool.size()].spec;
        spec.length = 60 + rng.below(5);
        frame = make_frame(port, spec);
        frame.burst = 1'b1;
        send_frame(frame);
      end
    end
    wait_sources();
    repeat (200) @(posedge clk);
  end
  settle();
  u_host.read_counters(0, counts);
  check(counts[C_LATE] > 0, "frames in every cycle on both ports caused no late drop");
  note($sformatf("late drops on port 0: %0d", counts[C_LATE]));

  // line rate afterwards: every frame has its own result
  allow_late[0] = 1'b0;
  allow_late[1] = 1'b0;
  offer_traffic(0, 400, '{60, 64, 65}, 0);
  offer_traffic(1, 400, '{60, 64, 65}, 0);
  settle();
  check_flow_stats();

  // a delete after the bursts still drains and completes
  cmd = blank_cmd(CMD_TCAM_DELETE);
  cmd.slot = TSLOT_W'(flow_pool[0].slot);
  u_host.send(cmd, rec);
  u_host.wait_done(rec, 5000);
  check(rec.done && rec.status == ST_OK, "delete after late drops did not complete");
endtask

// =============================================================================
// jumbo
// =============================================================================
task automatic test_jumbo();
  start_up();
  setup_profiles();
  install_flows(2 * NUM_BANKS, 1'b1, 25);
  offer_traffic(0, 24, '{9216}, 10);
  offer_traffic(1, 24, '{9216, 9216, 9000}, 10);
  offer_traffic(0, 40, '{60, 9216, 1500}, 10);
  offer_traffic(1, 40, '{64, 9216}, 10);
  settle();
  check_flow_stats();
endtask

// =============================================================================
// oversize
// =============================================================================
task automatic test_oversize();
  int unsigned lengths[$];
  start_up();
  setup_profiles();
  install_flows(2 * NUM_BANKS, 1'b1, 25);
  lengths = '{9216, 9217, 9280, 9281, 9300, 12000, 9215, 16000};
  foreach (lengths[idx]) begin
    for (int port = 0; port < 2; port++) begin
      inv_frame_spec_t spec;
      inv_frame frame;
      spec = flow_pool[rng.below(flow_pool.size())].spec;
      spec.length = int'(lengths[idx]);
      frame = make_frame(port, spec);
      frame.mac_error = (idx == 5);
      send_frame(frame);
      spec.length = 64;
      send_frame(make_frame(port, spec));
    end
  end
  settle();
  check(exp_low[0][C_OVERSIZE] == 6, "oversize frames not all counted by the model");
  check_flow_stats();
endtask

// =============================================================================
// push_burst
// =============================================================================
task automatic test_push_burst();
  start_up();
  setup_profiles();
  for (int idx = 0; idx < 12; idx++) begin
    flow_t flow;
    inv_action_t action;
    action = random_action(1'b0);
    action.vlan_op = VLAN_PUSH;
    add_flow_rule(random_flow(40), (idx % 3 == 0) ? -1 : idx % NUM_BANKS, action, 1 + rng.below(1000
                  ), flow);
    flow_pool.push_back(flow);
  end
  u_host.wait_all(10000);
  check_latency = 1'b1;
  offer_traffic(0, 1500, '{61, 62, 63, 64, 125, 128}, 0);
  offer_traffic(1, 1500, '{61, 62, 63, 64, 125, 128}, 0);
  settle();
  print_latency();
  check_flow_stats();
endtask

// =============================================================================
// hitless_update
// =============================================================================
task automatic test_hitless_update();
  int unsigned fill;
  flow_t hot[$];
  bit traffic_done;
  inv_cmd_rec rec;
  start_up();
  setup_profiles();

  // bank 0 filled so that inserts relocate entries
  if (!$value$plusargs("fill=%d", fill)) fill = (BANK_ENTRIES <= 2048) ? 80 : 40;
  u_host.poll_gap = 1;
  for (int idx = 0; idx < int'(BANK_ENTRIES * fill / 100); idx++) begin
    flow_t flow;
    add_flow_rule(random_flow(0), 0, forward_to(1 + rng.below(200)), 1 + rng.below(1000), flow);
    if (idx % 8 == 0 && hot.size() < 48) hot.push_back(flow);
    while (u_host.outstanding.size() > 5) @(posedge clk);
  end
  u_host.wait_all(100000);
  note($sformatf("bank 0 holds %0d entries", model.live_entries(0)));

  // a ternary rule under every hot flow, lower or higher than the exact
  for (int idx = 0; idx < 8; idx++) begin
    flow_t flow;
    add_flow_rule(hot[idx].spec, -1, random_action(1'b0), 500, flow);
  end
  u_host.wait_all(10000);
  flow_pool = hot;

  traffic_done = 1'b0;
  fork
    begin
      offer_traffic(0, frames_or(4000), '{60, 64, 65, 128}, 5);
      offer_traffic(1, frames_or(4000), '{60, 64, 65, 128}, 5);
      wait_sources();
      traffic_done = 1'b1;
    end
    begin
      repeat (200) @(posedge clk);
      while (!traffic_done) begin
        inv_cmd_t cmd;
        flow_t target;
        target = hot[rng.below(hot.size())];
        cmd = '0;
        cmd.bank = 0;
        cmd.key = key_of(target.spec, 0);
        case (rng.below(
            4
        ))
          0: begin
            cmd.opcode = CMD_EXACT_MODIFY;
            cmd.prio   = PRIO_W'(rng.below(1000));
            cmd.action = random_action(1'b1);
          end
          1: cmd.opcode = CMD_EXACT_DELETE;
          2: begin
            cmd.opcode = CMD_EXACT_INSERT;
            cmd.rule_id = RULE_ID_W'(alloc_rule());
            cmd.prio = PRIO_W'(rng.below(1000));
            cmd.action = random_action(1'b1);
          end
          default: begin
            // a new flow into the filled bank
            flow_t flow;
            cmd.opcode = CMD_EXACT_INSERT;
            flow.spec = random_flow(0);
            cmd.key = key_of(flow.spec, 0);
            cmd.rule_id = RULE_ID_W'(alloc_rule());
            cmd.prio = PRIO_W'(rng.below(1000));
            cmd.action = forward_to(rng.below(256));
          end
        endcase
        u_host.send(cmd, rec);
        u_host.wait_done(rec, 20000);
        repeat (rng.below(100)) @(posedge clk);
      end
    end
  join
  settle();
endtask

// =============================================================================
// tcam_retire_hitless
// =============================================================================
task automatic test_tcam_retire_hitless();
  flow_t flow;
  inv_frame_spec_t spec;
  inv_key_t key;
  inv_key_t mask;
  inv_cmd_rec rec;
  inv_cmd_t cmd;
  bit traffic_done;
  int unsigned slot_a;
  int unsigned slot_b;
  start_up();
  setup_profiles();
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_CPL);

  // one ternary rule covers a /16 of destinations
  spec = random_flow(0);
  key = key_of(spec, 0);
  mask = field_mask(fields('{FLD_ETH_TYPE, FLD_IP_DST}), 0, V4_PREFIX + 16);
  slot_a = 5;
  slot_b = 9;
  tcam_write(slot_a, key, mask, 300, 50, forward_to(1), 1'b0, 0, rec);
  u_host.wait_done(rec, 5000);
  for (int idx = 0; idx < 8; idx++) begin
    flow.spec = spec;
    flow.spec.ip_dst[15:0] = 16'(rng.next());
    flow.spec.l4_src = 16'(rng.next());
    flow.unit = -2;
    flow_pool.push_back(flow);
  end

  // a write into the valid slot is refused
  tcam_write(slot_a, key, mask, 301, 60, forward_to(2), 1'b0, 0, rec);
  u_host.wait_done(rec, 5000);
  check(rec.status == ST_BUSY, $sformatf("write to a valid slot: %s", rec.status.name()));

  traffic_done = 1'b0;
  fork
    begin
      offer_traffic(0, frames_or(3000), '{60, 64, 65}, 0);
      offer_traffic(1, frames_or(3000), '{60, 64, 65}, 0);
      wait_sources();
      traffic_done = 1'b1;
    end
    begin
      repeat (300) @(posedge clk);
      // modify in place
      cmd = blank_cmd(CMD_TCAM_MODIFY);
      cmd.slot = TSLOT_W'(slot_a);
      cmd.prio = 70;
      cmd.action = random_action(1'b1);
      u_host.send(cmd, rec);
      u_host.wait_done(rec, 5000);
      repeat (500) @(posedge clk);

      // A new slot without retire, alone in the command path, posts its
      // completion within TCAM_WRITE_BOUND cycles of its doorbell response.
      // irq_o rises at most IRQ_DELAY cycles after the posting.
      tcam_write(20, key_of(random_flow(0), 0), full_mask(), 310, 5, forward_to(9), 1'b0, 0, rec);
      u_host.wait_done(rec, 5000);
      begin
        longint rise;
        rise = rise_within(rec.accept_cycle, rec.done_cycle + IRQ_DELAY);
        check(rec.done && rise >= 0 && rise - rec.response_cycle <= TCAM_WRITE_BOUND + IRQ_DELAY,
              $sformatf(
              "ternary write under load: irq_o rose %0d cycles after the doorbell response, bound %0d",
              (rise < 0) ? -1 : rise - rec.response_cycle, TCAM_WRITE_BOUND));
        note($sformatf("ternary write under load: posted by %0d cycles after its doorbell response",
                       rise - rec.response_cycle));
      end
      repeat (300) @(posedge clk);

      // the match moves to a new slot with the old one retired
      tcam_write(slot_b, key, mask, 302, 40, random_action(1'b1), 1'b1, slot_a, rec);
      u_host.wait_done(rec, 10000);
      note($sformatf("ternary write with retire: %0d cycles", rec.latency()));
      repeat (500) @(posedge clk);

      // and back again
      tcam_write(slot_a, key, mask, 303, 45, random_action(1'b1), 1'b1, slot_b, rec);
      u_host.wait_done(rec, 10000);
      while (!traffic_done) @(posedge clk);
    end
  join
  settle();
  check_stats(300);
  check_stats(302);
  check_stats(303);
endtask

// =============================================================================
// retire_reuse
// =============================================================================
task automatic test_retire_reuse();
  inv_frame_spec_t spec;
  inv_key_t key;
  inv_key_t mask;
  inv_cmd_rec rec;
  inv_cmd_rec final_read;
  inv_counter old_counter;
  bit traffic_done;
  flow_t flow;
  localparam int unsigned REUSED = 77;
  start_up();
  setup_profiles();

  spec = random_flow(0);
  key  = key_of(spec, 0);
  mask = field_mask(fields('{FLD_ETH_TYPE, FLD_IP_DST}), 0, V4_PREFIX + 16);
  tcam_write(3, key, mask, REUSED, 50, forward_to(1), 1'b0, 0, rec);
  u_host.wait_done(rec, 5000);
  flow.spec = spec;
  flow.unit = -2;
  flow_pool.push_back(flow);

  traffic_done = 1'b0;
  fork
    begin
      offer_traffic(0, 2500, '{60, 64, 65}, 0);
      offer_traffic(1, 2500, '{60, 64, 65}, 0);
      wait_sources();
      traffic_done = 1'b1;
    end
    begin
      repeat (1000) @(posedge clk);
      old_counter = model.counter_of(REUSED);
      // the match moves to another rule ID and the old one is retired
      tcam_write(4, key, mask, 78, 50, forward_to(2), 1'b1, 3, rec);
      u_host.wait_done(rec, 10000);
      // its counters are final now
      stats_read(REUSED, 1'b0, final_read);
      // the retired ID goes at once to an exact rule on the same flow
      exact_insert(0, key, REUSED, 60, forward_to(3), 0, rec);
      u_host.wait_done(rec, 5000);
      while (!traffic_done) @(posedge clk);
    end
  join
  settle();
  check(
      old_counter.exact() && final_read.data0 == old_counter.packets_low &&
          final_read.data1 == old_counter.bytes_low,
      $sformatf(
      "retired rule read %0d packets %0d bytes, frames that hit it %0d and %0d",
      final_read.data0,
      final_read.data1,
      old_counter.packets_low,
      old_counter.bytes_low
      ));
  check(old_counter.packets_low > 0, "no frame hit the retired rule");
  check_stats(REUSED);
  check_stats(78);
  check(model.counter_of(REUSED).packets_low > 0, "no frame hit the reused rule ID");
endtask

// =============================================================================
// stats_under_load
// =============================================================================
task automatic test_stats_under_load();
  int unsigned tick;
  flow_t flow;
  inv_cmd_rec rec;
  inv_cmd_rec probe_first;
  inv_cmd_rec probe_last;
  inv_cmd_rec window_rec[2];
  int unsigned window_rule[2];
  int unsigned window_timeout[2];
  bit keeping;
  bit stop;
  longint read_sum[4];
  longint byte_sum[4];
  longint worst_read;
  int unsigned reads;
  longint aging_start;
  longint traffic_start;
  longint traffic_end;
  longint deadline;
  longint load;
  bit windows;
  int first_index;
  int last_index;
  localparam int unsigned EVENT_POLL = 100;
  start_up();
  setup_profiles();
  if (!$value$plusargs("tick=%d", tick)) tick = age_tick_choice();
  if (!$value$plusargs("load=%d", load)) load = 64'h7FFF_FFFF_FFFF;
  // the expiry windows hold only for a tick of at least P
  windows = (tick >= age_pass_bound());
  if (!windows) begin
    note($sformatf("AGE_TICK %0d below P %0d: expiry windows not checked", tick, age_pass_bound()));
  end
  // STATS_READ is timed by the rise of irq_o
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1);

  // Four hot rules, hit all the time, with the shortest timeout. Their
  // flows differ in every field a profile keeps, so no frame of one flow
  // hits another flow's rule.
  for (int idx = 0; idx < 4; idx++) begin
    inv_cmd_t cmd;
    flow.spec = random_flow(30);
    flow.spec.eth_dst[7:0] = 8'(idx);
    flow.spec.ip_src[23:16] = 8'(idx);
    flow.spec.ip_dst[23:8] = {8'(4 + idx), 8'(idx)};
    flow.unit = idx % NUM_BANKS;
    flow.rule_id = 10 + idx;
    cmd = blank_cmd(CMD_EXACT_INSERT);
    cmd.bank = BANK_W'(flow.unit);
    cmd.key = key_of(flow.spec, 0);
    cmd.rule_id = RULE_ID_W'(flow.rule_id);
    cmd.prio = PRIO_W'(100 + idx);
    cmd.action = forward_to(idx);
    cmd.timeout = 1;
    u_host.run_expect(cmd, ST_OK, rec);
    flow_pool.push_back(flow);
  end

  // Two idle rules at the ends of the rule ID space, inserted before aging
  // starts, so the first pass reports both and their events lie within P.
  idle_rule(1, 1, 1, probe_first);
  idle_rule(2, RULE_IDS - 1, 1, probe_last);

  foreach (read_sum[idx]) begin
    read_sum[idx] = 0;
    byte_sum[idx] = 0;
  end
  worst_read = 0;
  reads = 0;
  keeping = 1'b1;
  stop = 1'b0;
  fork
    keep_alive(keeping);
    begin
      repeat (200) @(posedge clk);
      u_host.reg_write(REG_AGE_TICK, tick);
      aging_start = cycle;
      wait_event(1, aging_start + tick + age_pass_bound(), EVENT_POLL);
      keeping = 1'b0;

      // idle rules inserted with the tick set, checked against the window
      window_rule = '{2, RULE_IDS / 2};
      window_timeout = '{1, 2};
      if (windows) begin
        for (int idx = 0; idx < 2; idx++) begin
          idle_rule(3 + idx, window_rule[idx], window_timeout[idx], window_rec[idx]);
        end
      end

      // line rate on both ports and STATS_READ until the first pass ends,
      // or for at most +load cycles of it
      traffic_start = cycle;
      deadline = aging_start + tick + 2 * age_pass_bound();
      fork
        begin
          stream_traffic(stop, '{60, 64, 65});
          traffic_end = cycle;
        end
        begin
          wait_event(RULE_IDS - 1, deadline, EVENT_POLL);
          stop = 1'b1;
        end
        begin
          while (!stop && cycle - traffic_start < load) @(posedge clk);
          stop = 1'b1;
        end
        begin
          while (!stop) begin
            int unsigned which;
            bit clear;
            longint latency;
            which = rng.below(4);
            clear = rng.chance(50);
            timed_stats_read(10 + which, clear, rec, latency);
            reads++;
            if (latency > worst_read) worst_read = latency;
            if (clear) begin
              read_sum[which] += rec.data0;
              byte_sum[which] += rec.data1;
            end
            repeat (50 + rng.below(200)) @(posedge clk);
          end
        end
      join
    end
  join
  settle();

  // nothing lost, nothing counted twice
  for (int idx = 0; idx < 4; idx++) begin
    inv_counter counter;
    stats_read(10 + idx, 1'b0, rec);
    counter = model.counter_of(10 + idx);
    check(
        counter.exact() && rec.data0 + read_sum[idx] == counter.packets_low &&
            rec.data1 + byte_sum[idx] == counter.bytes_low,
        $sformatf(
        "rule %0d: %0d cleared + %0d left = %0d packets, %0d hit it",
        10 + idx,
        read_sum[idx],
        rec.data0,
        read_sum[idx] + rec.data0,
        counter.packets_low
        ));
  end
  check(reads > 0, "no STATS_READ under load");
  note($sformatf("worst STATS_READ at line rate: %0d cycles over %0d reads", worst_read, reads));

  // the first pass, under load from its first visits on
  first_index = find_event(1);
  last_index  = find_event(RULE_IDS - 1);
  check(first_index >= 0 && last_index >= 0, $sformatf(
        "first pass: rule 1 %s and rule %0d %s by cycle %0d, AGE_TICK %0d written at %0d",
        (first_index >= 0) ? "expired" : "never expired",
        RULE_IDS - 1,
        (last_index >= 0) ? "expired" : "never expired",
        traffic_end,
        tick,
        aging_start
        ));
  if (first_index >= 0 && last_index >= 0) begin
    longint spread;
    spread = evt_log[last_index].after - evt_log[first_index].seen;
    if (evt_log[first_index].after - evt_log[last_index].seen > spread) begin
      spread = evt_log[first_index].after - evt_log[last_index].seen;
    end
    note($sformatf(
         "age pass about %0d cycles for %0d rule IDs, line rate from %0d to %0d of it, P %0d",
         evt_log[last_index].seen - evt_log[first_index].seen,
         RULE_IDS,
         traffic_start - evt_log[first_index].seen,
         traffic_end - evt_log[first_index].seen,
         age_pass_bound()
         ));
    check(spread <= age_pass_bound(), $sformatf(
          "events of one pass %0d cycles apart, P %0d", spread, age_pass_bound()));
  end

  // the window rules, with the ports idle once the pass is measured
  if (windows) begin
    for (int idx = 0; idx < 2; idx++) begin
      wait_event(window_rule[idx],
                 window_rec[idx].done_cycle + window_timeout[idx] * tick + age_pass_bound() +
                     EVENT_POLL, EVENT_POLL);
    end
    poll_events();
    for (int idx = 0; idx < 2; idx++) begin
      check_expiry_window(window_rule[idx], window_timeout[idx], window_rec[idx], tick);
    end
  end

  // hot rules expire only once their hits have stopped, every event once
  foreach (evt_log[idx]) begin
    bit hot;
    bit idle;
    hot  = (evt_log[idx].entry.rule_id >= 10 && evt_log[idx].entry.rule_id < 14);
    idle = (evt_log[idx].entry.rule_id == 1 || evt_log[idx].entry.rule_id == RULE_IDS - 1 ||
            (windows && (evt_log[idx].entry.rule_id == window_rule[0] ||
                         evt_log[idx].entry.rule_id == window_rule[1])));
    check(
        evt_log[idx].entry.kind == EVT_EXPIRY && evt_log[idx].entry.info == 0 &&
            (idle || (hot && evt_log[idx].after >= traffic_end)) &&
            find_event(evt_log[idx].entry.rule_id) == idx,
        $sformatf(
        "event kind %0d rule %0d info %0d at %0d, traffic ended at %0d",
        evt_log[idx].entry.kind,
        evt_log[idx].entry.rule_id,
        evt_log[idx].entry.info,
        evt_log[idx].seen,
        traffic_end
        ));
  end
endtask

// =============================================================================
// reset_mid_traffic
// =============================================================================
task automatic test_reset_mid_traffic();
  bit id_read_done;
  inv_frame first;
  inv_frame second;
  inv_frame_spec_t spec;
  logic [31:0] value;
  logic [1:0] resp;
  inv_cmd_rec rec;
  longint ready_seen;
  int unsigned rung;
  inv_bus_req first_write;
  inv_reg_map_t values;
  start_up();
  setup_profiles();
  install_flows(4 * NUM_BANKS, 1'b1, 25);

  // registers away from their reset values
  set_miss_cfg(1'b0, 8'h21, 1'b1, 8'h42);
  set_tokens(0, 100, 3);
  set_tokens(1, 200, 5);
  u_host.reg_write(REG_AGE_TICK, 32'h0012_3456);
  u_host.reg_write(REG_RESERVE, 32'h5);
  u_host.reg_write(REG_IRQ_ENABLE, 32'h7);
  offer_traffic(0, frames_or(400), '{60, 64, 200, 1500}, 10);
  offer_traffic(1, frames_or(400), '{60, 64, 200, 1500}, 10);

  // completions left in their queue until a doorbell is refused, so
  // commands are queued when reset comes
  u_host.poll_enable = 1'b0;
  rung = 0;
  do begin
    u_host.issue(blank_cmd(CMD_NOP), rec, resp);
    if (resp == 2'b00) rung++;
  end while (resp == 2'b00 && rung < 40);
  check(resp == 2'b10, $sformatf("doorbell %0d answered %0d with the queues full", rung + 1, resp));
  u_host.reg_read(REG_STATUS, value);
  check(value[STATUS_CMD_FULL] && value[STATUS_CMD_BUSY] && value[STATUS_CPL_LEVEL+:5] == 16,
        $sformatf("STATUS %h before the reset, %0d doorbells taken", value, rung));
  reg_check(REG_ERROR, 32'h1, "ERROR before the reset");
  reg_check(REG_DB_REFUSED, 32'h1, "DB_REFUSED before the reset");

  // reset in mid-frame on both ports
  while (!(rx_tvalid[0] && !rx_tlast[0] && rx_tvalid[1] && u_host.u_master.idle())) begin
    @(posedge clk);
  end
  u_rx0.flush();
  u_rx1.flush();
  rst_n <= 1'b0;
  repeat (5) @(posedge clk);
  check(!tx_tvalid[0] && !tx_tvalid[1] && !exc_tvalid && !axil_awready && !axil_arready,
        "a port is active in reset");
  wait_sources();
  scoreboard_reset();

  // in the first cycle after reset a frame on each port and a register
  // write, and a register read offered during reset; both accesses must
  // wait and then complete
  spec = default_spec();
  spec.length = 6 * 64;
  first = make_frame(0, spec);
  first.resync = 1'b1;
  first.burst = 1'b1;
  first.not_before = 64'h7FFF_FFFF_FFFF;
  second = make_frame(1, spec);
  second.resync = 1'b1;
  second.burst = 1'b1;
  second.not_before = 64'h7FFF_FFFF_FFFF;
  release_frames[0] = first;
  release_frames[1] = second;
  send_frame(first);
  send_frame(second);
  id_read_done = 1'b0;
  fork
    begin
      reg_check(REG_ID, ID_READ, "ID read offered in reset");
      id_read_done = 1'b1;
    end
  join_none
  repeat (3) @(posedge clk);
  release_request = 1'b1;
  wait (release_pending);
  u_host.u_master.write_from(REG_IRQ_ENABLE, 32'h2, release_cycle, first_write);
  while (!id_read_done) @(posedge clk);
  check(reset_rise_cycle == release_cycle && first_offers == 5'b11111, $sformatf(
        "reset rose at %0d, planned %0d, with rx0, rx1, arvalid, awvalid, wvalid %b",
        reset_rise_cycle, release_cycle, first_offers));
  check(first_write.offered == reset_rise_cycle && first_write.accepted >= reset_rise_cycle + 2 &&
            first_write.resp == 2'b00, $sformatf(
        "IRQ_ENABLE write offered at %0d, accepted at %0d, response %0d, reset rose at %0d",
        first_write.offered, first_write.accepted, first_write.resp, reset_rise_cycle));
  wait_sources();
  check(first.first_cycle == reset_rise_cycle && second.first_cycle == reset_rise_cycle, $sformatf(
        "frames after reset started at %0d and %0d, reset rose at %0d",
        first.first_cycle,
        second.first_cycle,
        reset_rise_cycle
        ));
  release_frames[0] = null;
  release_frames[1] = null;

  // every register at its reset value but the one just written, the
  // counters of both ports included
  values = u_host.reset_values(2);
  values[REG_IRQ_ENABLE] = 32'h2;
  values[REG_CONFIG] = {
    15'h0, 1'b0, 4'(TCAM_SLICE_BITS), 4'($clog2(TCAM_ENTRIES)), 4'($clog2(BANK_ENTRIES)),
    4'(NUM_BANKS)
  };
  u_host.check_registers(values, "after reset in mid-traffic");

  // frames during the sweep are dropped as not ready or classified
  for (int idx = 0; idx < 20; idx++) begin
    inv_frame frame;
    spec = random_flow(30);
    spec.length = 64;
    frame = make_frame(idx % 2, spec);
    frame.may_not_ready = 1'b1;
    frame.gap = 10;
    send_frame(frame);
  end
  do begin
    u_host.reg_read_timed(REG_STATUS, value, ready_seen);
  end while (!value[STATUS_READY]);
  wait_sources();

  // and at once after the sweep: a command and a frame, which is not dropped
  u_host.poll_enable = 1'b1;
  spec = random_flow(0);
  spec.length = 64;
  send_frame(make_frame(1, spec));

  // profiles are all zero, so an exact rule masks to zero and takes every
  // frame until it is deleted
  begin
    inv_cmd_t cmd;
    inv_cmd_rec deleted;
    exact_insert(NUM_BANKS - 1, key_of(random_flow(0), 0), alloc_rule(), 7, forward_to(5), 0, rec);
    u_host.wait_done(rec, 5000);
    check(rec.status == ST_OK, $sformatf("insert into a zero profile: %s", rec.status.name()));
    offer_traffic(0, 20, '{60, 64, 200}, 50);
    offer_traffic(1, 20, '{60, 64, 200}, 50);
    while (u_rx0.pending.size() > 4 || u_rx1.pending.size() > 4) @(posedge clk);
    cmd = blank_cmd(CMD_EXACT_DELETE);
    cmd.bank = BANK_W'(NUM_BANKS - 1);
    cmd.key = key_of(random_flow(0), 0);
    u_host.run_expect(cmd, ST_OK, deleted);
    settle();
    check_stats(rec.cmd.rule_id);
  end
  setup_profiles();
  settle();
  reg_check(REG_IRQ_ENABLE, 32'h2, "IRQ_ENABLE kept");

  // tables were cleared: rules installed before the reset are gone
  offer_traffic(0, 100, '{60, 64, 200}, 0);
  offer_traffic(1, 100, '{60, 64, 200}, 0);
  settle();

  // normal operation with new rules
  flow_pool.delete();
  install_flows(4 * NUM_BANKS, 1'b1, 25);
  offer_traffic(0, frames_or(400), '{60, 64, 200, 1500}, 10);
  offer_traffic(1, frames_or(400), '{60, 64, 200, 1500}, 10);
  settle();
  check_flow_stats();
  note($sformatf("reset window: %0d cycles checked", quiet_checks));
endtask

// =============================================================================
// rule_hit_every_cycle
// =============================================================================
task automatic test_rule_hit_every_cycle();
  flow_t flow;
  inv_cmd_rec rec;
  bit traffic_done;
  longint cleared;
  logic [31:0] counts[2][NUM_COUNTERS];
  localparam int unsigned RULE = 42;
  start_up();
  setup_profiles();
  flow.spec = random_flow(0);
  flow.unit = 0;
  flow.rule_id = RULE;
  exact_insert(0, key_of(flow.spec, 0), RULE, 10, forward_to(4), 0, rec);
  u_host.wait_done(rec, 5000);
  flow_pool.push_back(flow);

  // line rate on both ports, read and clear meanwhile
  cleared = 0;
  traffic_done = 1'b0;
  fork
    begin
      offer_traffic(0, 3000, '{60}, 0);
      offer_traffic(1, 3000, '{60}, 0);
      wait_sources();
      traffic_done = 1'b1;
    end
    begin
      while (!traffic_done) begin
        stats_read(RULE, 1'b1, rec);
        cleared += rec.data0;
        repeat (300) @(posedge clk);
      end
    end
  join
  settle();
  stats_read(RULE, 1'b1, rec);
  cleared += rec.data0;
  check(cleared == 6000, $sformatf("rule hit by 6000 frames counted %0d", cleared));

  // then a frame in every cycle on both ports: the rule counts exactly the
  // frames classified, whatever is dropped late
  allow_late[0] = 1'b1;
  allow_late[1] = 1'b1;
  for (int port = 0; port < 2; port++) u_host.read_counters(port, counts[port]);
  for (int idx = 0; idx < 2000; idx++) begin
    for (int port = 0; port < 2; port++) begin
      inv_frame frame;
      inv_frame_spec_t spec;
      spec = flow.spec;
      spec.length = 60;
      frame = make_frame(port, spec);
      frame.burst = 1'b1;
      send_frame(frame);
    end
  end
  settle();
  begin
    logic [31:0] after[2][NUM_COUNTERS];
    longint hits;
    for (int port = 0; port < 2; port++) u_host.read_counters(port, after[port]);
    hits = longint'(after[0][C_HITS] - counts[0][C_HITS]) + (after[1][C_HITS] - counts[1][C_HITS]);
    stats_read(RULE, 1'b0, rec);
    check(rec.data0 == hits, $sformatf("rule counted %0d packets, HITS grew by %0d", rec.data0, hits
          ));
    check(rec.data1 == hits * 60, $sformatf("rule counted %0d bytes for %0d hits", rec.data1, hits
          ));
  end
endtask

// =============================================================================
// stats_edge
// =============================================================================
// A STATS_READ whose doorbell response comes COUNT_LAG cycles after a frame
// completion must return that frame's hit. Each frame below is the only one
// in flight, but for the partner of an EDGE_FIRST frame, and its read is
// aimed so that the response lands at a chosen offset from the completion,
// mostly exactly COUNT_LAG. The write response latency of the doorbell is
// taken from the read before.
localparam int unsigned EDGE_FLOWS = 3;

// The earliest last beat of a store-and-forward frame, CUT_SPAN + 1 cycles
// after its first, on a frame whose key is as late as line rate allows: L4
// ports in the second beat, that beat 3 cycles after the first, and a
// partner frame on the other port starting in the same cycle.
localparam int unsigned FIRST_SPAN = CUT_SPAN + 1;
localparam int unsigned FIRST_SECOND_BEAT = 3;
localparam int unsigned FIRST_BEATS = FIRST_SPAN - FIRST_SECOND_BEAT + 2;

typedef enum int {
  EDGE_CUT,      // cut through, beats back to back
  EDGE_NEAR,     // store-and-forward, last beat CUT_SPAN + 1 to CUT_SPAN + 13 cycles after
  EDGE_LONG,     // store-and-forward, back to back, last beat CUT_SPAN + 15 or more after
  EDGE_PACED,    // store-and-forward, paced at line rate
  EDGE_FIRST,    // store-and-forward, last beat CUT_SPAN + 1 cycles after the first, late key
  EDGE_KINDS
} edge_kind_e;

function automatic int unsigned edge_length(edge_kind_e kind);
  case (kind)
    EDGE_CUT:   return rng.range(60, (CUT_SPAN + 1) * KEEP_W);
    EDGE_NEAR:  return rng.range((CUT_SPAN + 1) * KEEP_W + 1, (CUT_SPAN + 14) * KEEP_W);
    EDGE_LONG:  return rng.range((CUT_SPAN + 15) * KEEP_W + 1, 9216);
    EDGE_FIRST: return rng.range((FIRST_BEATS - 1) * KEEP_W + 1, FIRST_BEATS * KEEP_W);
    default:    return rng.range(1024, 9216);
  endcase
endfunction

// beats of an EDGE_FIRST frame: the second one FIRST_SECOND_BEAT cycles after
// the first, the rest back to back
function automatic void plan_first_edge(inv_frame frame);
  /* verilator no_inline_task */
  frame.beat_at.delete();
  for (int unsigned beat = 1; beat < FIRST_BEATS; beat++) begin
    frame.beat_at.push_back(longint'(FIRST_SECOND_BEAT + beat - 1));
  end
endfunction

task automatic test_stats_edge();
  flow_t flows[EDGE_FLOWS];
  inv_cmd_rec rec;
  inv_action_t action;
  longint unsigned total[EDGE_FLOWS];
  longint response_delay;
  int unsigned rounds;
  int unsigned at_edge[EDGE_KINDS];
  int unsigned counted_at_edge[EDGE_KINDS];
  longint latest_missing[EDGE_KINDS];
  bit any_counted[EDGE_KINDS];
  bit any_missing[EDGE_KINDS];
  longint earliest_counted[EDGE_KINDS];
  int offsets[$];
  string kind_names[EDGE_KINDS];
  bit traffic_done;
  longint unsigned cleared[EDGE_FLOWS];
  kind_names = '{"cut-through", "store-and-forward near the cut span",
                 "store-and-forward back to back", "store-and-forward paced",
                 "store-and-forward ending first after a late key"};
  start_up();
  setup_profiles();

  // one rule that forwards, one that drops and one sent to the host, all
  // in bank 0, whose profile leaves out in_port
  for (int idx = 0; idx < EDGE_FLOWS; idx++) begin
    flows[idx].spec = random_flow(30);
    flows[idx].spec.ip_src[23:16] = 8'(idx);
    flows[idx].spec.ip_dst[23:8] = {8'(8 + idx), 8'(idx)};
    flows[idx].unit = 0;
    flows[idx].rule_id = alloc_rule();
    action = forward_to(idx + 1);
    if (idx == 1) action.kind = ACT_DROP;
    if (idx == 2) action.kind = ACT_TO_HOST;
    exact_insert(flows[idx].unit, key_of(flows[idx].spec, 0), flows[idx].rule_id, 50, action, 0,
                 rec);
    u_host.wait_done(rec, 5000);
    check(rec.status == ST_OK, $sformatf("insert of rule %0d: %s", flows[idx].rule_id,
                                         rec.status.name()));
    flow_pool.push_back(flows[idx]);
    total[idx] = 0;
    cleared[idx] = 0;
  end
  for (int kind = 0; kind < EDGE_KINDS; kind++) begin
    at_edge[kind] = 0;
    counted_at_edge[kind] = 0;
    latest_missing[kind] = 0;
    earliest_counted[kind] = 0;
    any_counted[kind] = 1'b0;
    any_missing[kind] = 1'b0;
  end

  // doorbell response latency, from a first read of each rule
  response_delay = 0;
  for (int idx = 0; idx < EDGE_FLOWS; idx++) begin
    stats_read(flows[idx].rule_id, 1'b0, rec);
    if (rec.response_cycle - rec.doorbell_cycle > response_delay) begin
      response_delay = rec.response_cycle - rec.doorbell_cycle;
    end
  end

  // Offsets of the response from the edge, taken in turn by the rounds of
  // each kind: on the edge in half of them, one cycle either side of it,
  // and down to the completion itself and a little before it, which shows
  // the lag of the design.
  offsets = '{0, -1, 0, 1, 0, -16, 0, -32, 0, -48, 0, -56, 0, -60, 0, -64, 0, -68, 0, -72};
  rounds = frames_or(offsets.size() * EDGE_KINDS);

  // one frame at a time, each read at its aimed offset
  for (int unsigned round = 0; round < rounds; round++) begin
    edge_kind_e kind;
    int which;
    int port;
    int offset;
    inv_frame frame;
    inv_frame partner;
    int partner_flow;
    inv_frame_spec_t spec;
    inv_cmd_t cmd;
    longint done_at;
    longint target;
    longint reached;
    bit clear;
    kind  = edge_kind_e'(round % EDGE_KINDS);
    which = int'(rng.below(EDGE_FLOWS));
    port  = int'(rng.below(2));
    clear = rng.chance(50);
    offset = offsets[(round / EDGE_KINDS) % offsets.size()];
    spec = flows[which].spec;
    spec.length = int'(edge_length(kind));
    if (kind == EDGE_FIRST) spec.ip_options = 40;
    if (port == 0) u_rx0.set_paced(kind == EDGE_PACED, PACE_JITTER);
    else u_rx1.set_paced(kind == EDGE_PACED, PACE_JITTER);
    frame = make_frame(port, spec);
    partner = null;
    if (kind == EDGE_FIRST) begin
      inv_frame_spec_t partner_spec;
      longint start;
      partner_flow = (which + 1) % EDGE_FLOWS;
      partner_spec = flows[partner_flow].spec;
      partner_spec.length = int'(edge_length(kind));
      partner_spec.ip_options = 40;
      partner = make_frame(1 - port, partner_spec);
      plan_first_edge(frame);
      plan_first_edge(partner);
      start = cycle + 4;
      if (u_rx0.free_from() > start) start = u_rx0.free_from();
      if (u_rx1.free_from() > start) start = u_rx1.free_from();
      frame.not_before = start;
      partner.not_before = start;
      send_frame(partner);
      total[partner_flow]++;
    end
    send_frame(frame);

    // Beats back to back end frame.beats() - 1 cycles after the first, and
    // the beats of an EDGE_FIRST frame FIRST_SPAN cycles after it, so the
    // read is aimed as soon as the frame starts and staged while it comes
    // in. A paced frame is aimed once its last beat is known.
    while (frame.first_cycle < 0) @(posedge clk);
    if (kind == EDGE_PACED) while (!frame.sent) @(posedge clk);
    if (kind == EDGE_PACED) done_at = completion_cycle(frame);
    else if (kind == EDGE_FIRST) done_at = completion_at(frame.first_cycle,
                                                         frame.first_cycle + longint'(FIRST_SPAN));
    else done_at = completion_at(frame.first_cycle,
                                 frame.first_cycle + longint'(frame.beats()) - 1);
    target = done_at + longint'(COUNT_LAG) + longint'(offset);
    cmd = blank_cmd(CMD_STATS_READ);
    cmd.rule_id = RULE_ID_W'(flows[which].rule_id);
    cmd.clear = clear;
    u_host.run_at(cmd, target - response_delay, rec);
    check(rec.status == ST_OK, $sformatf("STATS_READ of rule %0d: %s", flows[which].rule_id,
                                         rec.status.name()));
    while (!frame.sent) @(posedge clk);
    total[which]++;
    check((frame.last_cycle - frame.first_cycle > CUT_SPAN) == (kind != EDGE_CUT), $sformatf(
          "frame %0d of %0d bytes spans %0d cycles, not %s", frame.id, frame.data.size(),
          frame.last_cycle - frame.first_cycle, kind_names[kind]));
    if (kind == EDGE_FIRST) begin
      while (!partner.sent) @(posedge clk);
      check(frame.last_cycle - frame.first_cycle == longint'(FIRST_SPAN) &&
            partner.first_cycle == frame.first_cycle &&
            partner.last_cycle == frame.last_cycle, $sformatf(
            {"frame %0d on port %0d spans %0d to %0d and its partner %0d to %0d, ",
             "not %0d cycles together"}, frame.id, port, frame.first_cycle, frame.last_cycle,
            partner.first_cycle, partner.last_cycle, FIRST_SPAN));
    end
    done_at = completion_cycle(frame);
    response_delay = rec.response_cycle - rec.doorbell_cycle;

    // the frame is the last hit of the rule, and every other hit is long out
    reached = rec.response_cycle - done_at;
    if (rec.data0 + cleared[which] == total[which]) begin
      if (!any_counted[kind] || reached < earliest_counted[kind]) earliest_counted[kind] = reached;
      any_counted[kind] = 1'b1;
    end else begin
      if (!any_missing[kind] || reached > latest_missing[kind]) latest_missing[kind] = reached;
      any_missing[kind] = 1'b1;
    end
    if (reached == longint'(COUNT_LAG)) begin
      at_edge[kind]++;
      if (rec.data0 + cleared[which] == total[which]) counted_at_edge[kind]++;
    end
    if (clear) cleared[which] += rec.data0;
    repeat (20) @(posedge clk);
  end
  u_rx0.set_paced(1'b0, 0);
  u_rx1.set_paced(1'b0, 0);
  settle();

  // every kind was read exactly at the edge
  for (int kind = 0; kind < EDGE_KINDS; kind++) begin
    check(at_edge[kind] > 0, $sformatf("no read of a %s frame at the edge", kind_names[kind]));
    note($sformatf({"%s: %0d of %0d reads at the edge counted the frame, counted from %s ",
                    "cycles after the completion, missing up to %s"}, kind_names[kind],
                   counted_at_edge[kind], at_edge[kind],
                   any_counted[kind] ? $sformatf("%0d", earliest_counted[kind]) : "no",
                   any_missing[kind] ? $sformatf("%0d", latest_missing[kind]) : "no"));
  end

  // Long frames on both ports for the forwarding and TO_HOST rules, with
  // reads back to back, so that reads meet completions at every offset
  traffic_done = 1'b0;
  fork
    begin
      for (int idx = 0; idx < int'(rounds); idx++) begin
        for (int port = 0; port < 2; port++) begin
          inv_frame_spec_t spec;
          int which;
          which = (idx + port) % 2 == 0 ? 0 : 2;
          spec = flows[which].spec;
          spec.length = int'(edge_length(edge_kind_e'(rng.below(EDGE_PACED))));
          send_frame(make_frame(port, spec));
          total[which]++;
        end
      end
      wait_sources();
      traffic_done = 1'b1;
    end
    begin
      while (!traffic_done) begin
        int which;
        bit clear;
        which = rng.chance(50) ? 0 : 2;
        clear = rng.chance(50);
        stats_read(flows[which].rule_id, clear, rec);
        if (clear) cleared[which] += rec.data0;
      end
    end
  join
  settle();

  // nothing lost or counted twice
  for (int idx = 0; idx < EDGE_FLOWS; idx++) begin
    stats_read(flows[idx].rule_id, 1'b0, rec);
    check(rec.data0 + cleared[idx] == total[idx], $sformatf(
          "rule %0d: %0d cleared + %0d left, %0d frames hit it", flows[idx].rule_id,
          cleared[idx], rec.data0, total[idx]));
  end
endtask

// =============================================================================
// delete_in_flight
// =============================================================================
task automatic test_delete_in_flight();
  flow_t flow;
  inv_cmd_rec rec;
  inv_cmd_rec final_read;
  inv_cmd_t cmd;
  inv_counter counter;
  bit traffic_done;
  inv_key_t mask;
  localparam int unsigned RULE = 55;
  start_up();
  setup_profiles();
  flow.spec = random_flow(0);
  flow.unit = 0;
  flow.rule_id = RULE;
  exact_insert(0, key_of(flow.spec, 0), RULE, 100, forward_to(4), 0, rec);
  u_host.wait_done(rec, 5000);
  // a lower rule that takes over after the delete
  mask = field_mask(fields('{FLD_ETH_TYPE, FLD_IP_DST}), 0, V4_PREFIX + 16);
  tcam_write(0, key_of(flow.spec, 0), mask, 56, 10, forward_to(5), 1'b0, 0, rec);
  u_host.wait_done(rec, 5000);
  flow_pool.push_back(flow);

  traffic_done = 1'b0;
  fork
    begin
      offer_traffic(0, frames_or(2000), '{60, 64, 65, 300}, 0);
      offer_traffic(1, frames_or(2000), '{60, 64, 65, 300}, 0);
      wait_sources();
      traffic_done = 1'b1;
    end
    begin
      repeat (1500) @(posedge clk);
      counter = model.counter_of(RULE);
      cmd = blank_cmd(CMD_EXACT_DELETE);
      cmd.bank = 0;
      cmd.key = key_of(flow.spec, 0);
      u_host.send(cmd, rec);
      u_host.wait_done(rec, 10000);
      stats_read(RULE, 1'b0, final_read);
      while (!traffic_done) @(posedge clk);
    end
  join
  settle();
  check(
      counter.exact() && final_read.data0 == counter.packets_low &&
          final_read.data1 == counter.bytes_low,
      $sformatf(
      "deleted rule read %0d packets right after its completion, %0d hit it",
      final_read.data0,
      counter.packets_low
      ));
  check(counter.packets_low > 0, "no frame hit the deleted rule");
  check_stats(RULE);
  check_stats(56);
endtask

// =============================================================================
// overload
// =============================================================================
// One-beat frames in every cycle on both ports, beyond line rate, all on one
// rule that pushes a tag, with runts and MAC errors mixed in, random tx
// stalls, STATS_READ polling and aging. Every frame is delivered or dropped
// whole and counted, and no count is lost.
task automatic test_overload();
  flow_t flow;
  inv_cmd_rec rec;
  inv_cmd_rec probe_rec;
  inv_cmd_rec idle_rec;
  inv_cmd_t cmd;
  inv_action_t action;
  bit stop;
  int unsigned count;
  int unsigned tick;
  int unsigned sent;
  logic [31:0] start_counts[2][NUM_COUNTERS];
  logic [31:0] end_counts[2][NUM_COUNTERS];
  longint hits;
  longint cleared_packets;
  longint cleared_bytes;
  longint worst_read;
  int unsigned reads;
  longint aging_start;
  longint traffic_start;
  longint traffic_end;
  longint deadline;
  inv_counter counter;
  localparam int unsigned HOT_RULE = 21;
  localparam int unsigned PROBE_RULE = 1;
  // far enough into the ID space to be visited after the probe
  localparam int unsigned IDLE_RULE = (RULE_IDS > 4097) ? 4096 : RULE_IDS - 1;
  localparam int unsigned EVENT_POLL = 200;
  start_up();
  setup_profiles();
  if (!$value$plusargs("tick=%d", tick)) tick = age_tick_choice();
  // at least this many frames per port, and on until the idle rule expires
  if (!$value$plusargs("frames=%d", count)) count = 20000;
  u_host.reg_write(REG_AGE_TICK, tick);
  aging_start = cycle;
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1);

  // the rule every frame hits, which may go unhit for a while and so has
  // no timeout
  flow.spec = random_flow(0);
  flow.unit = 0;
  flow.rule_id = HOT_RULE;
  action = forward_to(6);
  action.vlan_op = VLAN_PUSH;
  action.vlan_tci = 16'h5123;
  cmd = blank_cmd(CMD_EXACT_INSERT);
  cmd.bank = 0;
  cmd.key = key_of(flow.spec, 0);
  cmd.rule_id = RULE_ID_W'(HOT_RULE);
  cmd.prio = 10;
  cmd.action = action;
  u_host.run_expect(cmd, ST_OK, rec);

  // a probe rule shows where a pass starts, then an idle rule further on
  // must expire under the overload
  idle_rule(1, PROBE_RULE, 1, probe_rec);
  wait_event(PROBE_RULE, probe_rec.done_cycle + tick + age_pass_bound(), EVENT_POLL);
  idle_rule(2, IDLE_RULE, 1, idle_rec);

  for (int port = 0; port < 2; port++) u_host.read_counters(port, start_counts[port]);
  u_tx0.set_ready_percent(60);
  u_tx1.set_ready_percent(85);
  allow_late[0] = 1'b1;
  allow_late[1] = 1'b1;
  allow_out_full[0] = 1'b1;
  allow_out_full[1] = 1'b1;
  cleared_packets = 0;
  cleared_bytes = 0;
  worst_read = 0;
  reads = 0;
  sent = 0;
  stop = 1'b0;
  traffic_start = cycle;
  deadline = idle_rec.done_cycle + tick + age_pass_bound();
  fork
    // one-beat frames on every cycle of both ports, runts and MAC errors
    // mixed in
    begin
      while (!stop) begin
        for (int idx = 0; idx < 64; idx++) begin
          for (int port = 0; port < 2; port++) begin
            inv_frame frame;
            inv_frame_spec_t spec;
            spec = flow.spec;
            spec.length = 60 + rng.below(5);
            frame = make_frame(port, spec);
            case (rng.below(
                16
            ))
              0: frame.data = frame.data[0:rng.below(59)];
              1: frame.mac_error = 1'b1;
              default: ;
            endcase
            frame.burst = 1'b1;
            send_frame(frame);
          end
        end
        sent += 64;
        while (!stop && u_rx0.pending.size() > 32) @(posedge clk);
      end
      wait_sources();
    end
    begin
      while (sent < count || (find_event(IDLE_RULE) < 0 && cycle <= deadline)) begin
        poll_events();
        repeat (EVENT_POLL) @(posedge clk);
      end
      stop = 1'b1;
    end
    begin
      while (!stop) begin
        bit clear;
        longint latency;
        clear = rng.chance(50);
        timed_stats_read(HOT_RULE, clear, rec, latency);
        reads++;
        if (latency > worst_read) worst_read = latency;
        if (clear) begin
          cleared_packets += rec.data0;
          cleared_bytes += rec.data1;
        end
        repeat (100 + rng.below(100)) @(posedge clk);
      end
    end
  join
  traffic_end = cycle;
  settle();
  poll_events();

  // the rule counted exactly the frames classified, cleared or not
  for (int port = 0; port < 2; port++) u_host.read_counters(port, end_counts[port]);
  hits = longint'(end_counts[0][C_HITS] - start_counts[0][C_HITS]) +
      (end_counts[1][C_HITS] - start_counts[1][C_HITS]);
  check(hits > 0, "no frame hit the rule under overload");
  stats_read(HOT_RULE, 1'b0, rec);
  counter = model.counter_of(HOT_RULE);
  check(cleared_packets + rec.data0 == hits, $sformatf(
        "rule counted %0d + %0d packets, HITS grew by %0d", cleared_packets, rec.data0, hits));
  check(cleared_packets + rec.data0 >= counter.packets_low &&
        cleared_packets + rec.data0 <= counter.packets_high &&
        cleared_bytes + rec.data1 >= counter.bytes_low &&
        cleared_bytes + rec.data1 <= counter.bytes_high, $sformatf(
        "rule counted %0d packets %0d bytes, model %0d..%0d and %0d..%0d",
        cleared_packets + rec.data0,
        cleared_bytes + rec.data1,
        counter.packets_low,
        counter.packets_high,
        counter.bytes_low,
        counter.bytes_high
        ));
  check_stats(PROBE_RULE);
  check_stats(IDLE_RULE);
  check(end_counts[0][C_LATE] != start_counts[0][C_LATE] ||
        end_counts[1][C_LATE] != start_counts[1][C_LATE],
        "one-beat frames on every cycle caused no late drop");
  note($sformatf(
       "overload: %0d cycles, %0d frames per port, %0d late, %0d hits, %0d STATS_READ, worst %0d cycles",
       traffic_end - traffic_start,
       sent,
       (end_counts[0][C_LATE] - start_counts[0][C_LATE]) +
           (end_counts[1][C_LATE] - start_counts[1][C_LATE]),
       hits,
       reads,
       worst_read
       ));
  check(reads > 0, "no STATS_READ under overload");

  // aging kept going: the idle rules expired in their windows
  check_expiry_window(PROBE_RULE, 1, probe_rec, tick);
  check_expiry_window(IDLE_RULE, 1, idle_rec, tick);
  foreach (evt_log[idx]) begin
    check(
        evt_log[idx].entry.kind == EVT_EXPIRY && find_event(evt_log[idx].entry.rule_id) == idx &&
            (evt_log[idx].entry.rule_id == PROBE_RULE ||
             evt_log[idx].entry.rule_id == IDLE_RULE),
        $sformatf(
        "event kind %0d rule %0d at %0d, traffic ended at %0d",
        evt_log[idx].entry.kind,
        evt_log[idx].entry.rule_id,
        evt_log[idx].seen,
        traffic_end
        ));
  end
endtask

// =============================================================================
// token_refill
// =============================================================================
task automatic miss_records(input int unsigned port, input int unsigned count, output longint sent,
                            output longint last);
  longint first;
  longint sent_before;
  longint refused_before;
  longint refused;
  exc_counts(port, sent_before, refused_before);
  burst_of_misses(port, count, first, last);
  settle();
  exc_counts(port, sent, refused);
  sent = sent - sent_before;
  check(sent + refused - refused_before == count, $sformatf(
        "port %0d: %0d sent + %0d refused for %0d misses", port, sent, refused - refused_before,
        count));
endtask

// A TOKEN_CFG write refills its own bucket, also when it repeats the value.
// The period is long, so a drained bucket gains at most one token per
// period elapsed.
task automatic test_token_refill();
  longint sent;
  longint last;
  longint emptied;
  longint gained;
  localparam int unsigned PERIOD = 65535;
  localparam int unsigned BURST = 6;
  localparam int unsigned MISSES = 12;
  localparam logic [31:0] VALUE = {12'h0, 4'(BURST), 16'(PERIOD)};
  start_up();
  setup_profiles();
  set_tokens(0, PERIOD, BURST);
  set_tokens(1, PERIOD, BURST);
  reg_check(REG_TOKEN_CFG0, VALUE, "TOKEN_CFG0");

  // drain port 0
  miss_records(0, MISSES, sent, last);
  emptied = last;
  check(sent >= BURST && sent <= BURST + 1, $sformatf(
        "port 0: %0d records from a full bucket of %0d", sent, BURST));

  // the same value again refills it
  set_tokens(0, PERIOD, BURST);
  reg_check(REG_TOKEN_CFG0, VALUE, "TOKEN_CFG0 rewritten");
  miss_records(0, MISSES, sent, last);
  check(sent >= BURST && sent <= BURST + 1, $sformatf(
        "port 0: %0d records after TOKEN_CFG0 was rewritten with its value, bucket of %0d", sent,
        BURST));
  emptied = last;

  // a write of the other port's register does not
  set_tokens(1, PERIOD, BURST);
  miss_records(0, MISSES, sent, last);
  gained = (last - emptied) / PERIOD + 1;
  check(sent <= gained, $sformatf(
        "port 0: %0d records after a TOKEN_CFG1 write, %0d tokens at most", sent, gained));

  // port 1 likewise, from its own drained bucket
  miss_records(1, MISSES, sent, last);
  check(sent >= BURST && sent <= BURST + 1, $sformatf(
        "port 1: %0d records from a full bucket of %0d", sent, BURST));
  emptied = last;
  miss_records(1, MISSES, sent, last);
  gained = (last - emptied) / PERIOD + 1;
  check(sent <= gained, $sformatf("port 1: %0d records from a drained bucket", sent));
  set_tokens(1, PERIOD, BURST);
  miss_records(1, MISSES, sent, last);
  check(sent >= BURST && sent <= BURST + 1, $sformatf(
        "port 1: %0d records after TOKEN_CFG1 was rewritten with its value, bucket of %0d", sent,
        BURST));
endtask

// =============================================================================
// full_insert
// =============================================================================
// Bank 0 is filled until an insert completes FULL. A FULL insert leaves the
// table as it was, so a new flow whose masked key has the same hash lands on
// the same two buckets and completes FULL as well. Such flows are inserted
// one every INSERT_BOUND cycles while both ports run at line rate.
localparam int unsigned FULL_BANK = 0;
localparam int unsigned FILL_PRIO = 2000;

// a flow outside the addresses of random_flow, so that no pool rule matches it
function automatic inv_frame_spec_t fill_flow();
  inv_frame_spec_t spec;
  spec = random_flow(0);
  spec.eth_dst = {40'h02_00_00_00_20, 8'(rng.next())};
  spec.ip_src = {8'd11, 24'(rng.next())};
  spec.ip_dst = {8'd12, 24'(rng.next())};
  return spec;
endfunction

function automatic logic [31:0] flow_hash(inv_frame_spec_t spec, int unsigned bank);
  /* verilator no_inline_task */
  inv_profile_t profile;
  profile = standard_profile(bank);
  return crc32c_key(profile.seed, key_of(spec, 0) & profile_mask(profile));
endfunction

// the flow with its L4 ports solved so that its masked key hashes to target
function automatic inv_frame_spec_t flow_with_hash(inv_frame_spec_t base, int unsigned bank,
                                                   logic [31:0] target);
  /* verilator no_inline_task */
  inv_profile_t profile;
  inv_frame_spec_t spec;
  inv_key_t key;
  logic [31:0] origin;
  logic [31:0] columns[32];
  logic [31:0] ports;
  profile = standard_profile(bank);
  spec = base;
  spec.l4_src = '0;
  spec.l4_dst = '0;
  key = key_of(spec, 0) & profile_mask(profile);
  origin = crc32c_key(profile.seed, key);
  for (int col = 0; col < 32; col++) begin
    inv_key_t probe;
    probe = key;
    {probe.l4_src, probe.l4_dst} = 32'd1 << col;
    columns[col] = crc32c_key(profile.seed, probe) ^ origin;
  end
  ports = inv_gf2_pkg::solve_gf2(columns, target ^ origin);
  spec.l4_src = ports[31:16];
  spec.l4_dst = ports[15:0];
  return spec;
endfunction

task automatic full_bank_insert(input inv_frame_spec_t spec, output flow_t flow);
  inv_cmd_rec rec;
  flow.spec    = spec;
  flow.unit    = FULL_BANK;
  flow.slot    = 0;
  flow.rule_id = alloc_rule();
  exact_insert(FULL_BANK, key_of(spec, 0), flow.rule_id, FILL_PRIO, forward_to(flow.rule_id % 16),
               0, rec);
  flow.rec = rec;
endtask

task automatic test_full_insert();
  int unsigned inserts;
  flow_t fill[$];
  inv_frame_spec_t refused[$];
  inv_cmd_rec stream[$];
  inv_cmd_rec probe;
  logic [31:0] target;
  logic [31:0] status;
  int unsigned scanned;
  int unsigned installed;
  bit found;
  bit stop;
  longint latency_total;
  longint latency_worst;
  int unsigned latency_count;
  int unsigned backlog_worst;
  longint service_worst;
  longint last_posted;
  longint last_read;
  if (!$value$plusargs("inserts=%d", inserts)) inserts = 32;
  start_up();
  setup_profiles();
  install_flows(6 * NUM_BANKS + 8, 1'b1, 25);

  // fill, without traffic, until the first FULL
  found = 1'b0;
  scanned = 0;
  while (!found && fill.size() < BANK_ENTRIES + 64) begin
    flow_t flow;
    full_bank_insert(fill_flow(), flow);
    fill.push_back(flow);
    while (scanned < fill.size() && fill[scanned].rec.finished) begin
      if (fill[scanned].rec.done && fill[scanned].rec.status == ST_FULL) found = 1'b1;
      scanned++;
    end
  end
  u_host.wait_all(100000);
  for (int idx = fill.size() - 1; idx >= 0; idx--) begin
    if (fill[idx].rec.done && fill[idx].rec.status == ST_FULL) begin
      refused.push_back(fill[idx].spec);
      fill.delete(idx);
    end
  end
  check(refused.size() != 0, $sformatf("bank %0d took %0d inserts without FULL", FULL_BANK,
                                       fill.size()));
  if (refused.size() == 0) return;

  // A probe with the hash of a refused flow that completes FULL fixes the
  // buckets. One that completes OK changed the table, so another is sent.
  target = flow_hash(refused[0], FULL_BANK);
  found = 1'b0;
  for (int attempt = 0; attempt < 64 && !found; attempt++) begin
    flow_t flow;
    full_bank_insert(flow_with_hash(fill_flow(), FULL_BANK, target), flow);
    u_host.wait_done(flow.rec, 100000);
    check(flow_hash(flow.spec, FULL_BANK) == target, "probe flow does not have the chosen hash");
    if (flow.rec.done && flow.rec.status == ST_FULL) begin
      refused.push_back(flow.spec);
      probe = flow.rec;
      found = 1'b1;
    end else begin
      fill.push_back(flow);
    end
  end
  check(found, "no probe with a refused flow's hash completed FULL");
  if (!found) return;
  installed = model.live_entries(FULL_BANK);
  note($sformatf("bank %0d full at %0d of %0d entries (%0d%%), %0d flows of the fill refused",
                 FULL_BANK, installed, BANK_ENTRIES, installed * 100 / BANK_ENTRIES,
                 refused.size()));

  // line rate on both ports, one insert into the full bank every
  // INSERT_BOUND cycles, whatever the backlog
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1);
  u_host.poll_gap = 1;
  u_host.max_outstanding = 1000;
  irq_rises.delete();
  check_latency = 1'b1;
  stop = 1'b0;
  fork
    begin
      while (!stop) begin
        for (int port = 0; port < 2; port++) begin
          for (int idx = 0; idx < 64; idx++) begin
            inv_frame_spec_t spec;
            int unsigned pick;
            pick = rng.below(10);
            if (pick < 5) spec = flow_pool[rng.below(flow_pool.size())].spec;
            else if (pick < 9) spec = fill[rng.below(fill.size())].spec;
            else spec = refused[rng.below(refused.size())];
            spec.length = rng.chance(50) ? 64 : 65;
            send_frame(make_frame(port, spec));
          end
        end
        while (!stop && u_rx0.pending.size() > 32) @(posedge clk);
      end
      wait_sources();
    end
    begin
      longint next_at;
      longint limit;
      bit all_done;
      repeat (200) @(posedge clk);
      next_at = cycle;
      for (int idx = 0; idx < int'(inserts); idx++) begin
        flow_t flow;
        while (cycle < next_at) @(posedge clk);
        next_at += INSERT_BOUND;
        u_host.reg_read(REG_STATUS, status);
        check(!status[STATUS_CMD_FULL], $sformatf("insert %0d: STATUS.cmd_full before its doorbell",
                                                  idx));
        full_bank_insert(flow_with_hash(fill_flow(), FULL_BANK, target), flow);
        stream.push_back(flow.rec);
        refused.push_back(flow.spec);
      end
      limit = cycle + 4 * INSERT_BOUND * inserts;
      do begin
        @(posedge clk);
        all_done = 1'b1;
        foreach (stream[idx]) all_done &= stream[idx].finished;
      end while (!all_done && cycle < limit);
      stop = 1'b1;
    end
  join
  settle();

  // every insert FULL within the bound, and the backlog within its bound
  latency_total = 0;
  latency_worst = 0;
  latency_count = 0;
  backlog_worst = 0;
  service_worst = 0;
  last_posted = -1;
  last_read = probe.done_cycle;
  foreach (stream[idx]) begin
    inv_cmd_rec rec;
    longint posted;
    longint latency;
    int unsigned backlog;
    rec = stream[idx];
    check(rec.doorbell_resp == 2'b00 && rec.done && rec.status == ST_FULL, $sformatf(
          "insert %0d into the full bank: doorbell response %0d, %s", idx, rec.doorbell_resp,
          rec.done ? rec.status.name() : "no completion"));
    if (!rec.done) continue;

    // Posting time from the rise of irq_o once the previous completion was
    // read, else the completion read itself.
    posted = -1;
    foreach (irq_rises[item]) begin
      if (posted < 0 && irq_rises[item] >= rec.response_cycle &&
          irq_rises[item] > last_read && irq_rises[item] <= rec.done_cycle) begin
        posted = irq_rises[item];
      end
    end
    if (posted < 0) posted = rec.done_cycle;
    last_read = rec.done_cycle;
    if (posted != rec.done_cycle) begin
      latency = posted - rec.response_cycle;
      check(latency <= INSERT_BOUND + IRQ_DELAY, $sformatf(
            "insert %0d: FULL posted %0d cycles after its doorbell response, bound %0d", idx,
            latency, INSERT_BOUND));
    end else begin
      latency = rec.done_cycle - rec.response_cycle;
      check(latency <= INSERT_BOUND + POLL_SLACK, $sformatf(
            "insert %0d: FULL read %0d cycles after its doorbell response, bound %0d", idx,
            latency, INSERT_BOUND));
    end
    latency_total += latency;
    latency_count++;
    if (latency > latency_worst) latency_worst = latency;

    // time taken by this insert alone, from its doorbell response or the
    // previous posting, whichever is later
    begin
      longint service;
      service = posted - ((last_posted > rec.response_cycle) ? last_posted : rec.response_cycle);
      if (service > service_worst) service_worst = service;
      last_posted = posted;
    end

    // Commands answered and not yet completed when this doorbell was
    // answered, this one included. The completion read stands for the
    // posting, so the count is high by the polling delay.
    backlog = 0;
    foreach (u_host.history[item]) begin
      inv_cmd_rec other;
      other = u_host.history[item];
      if (other.response_cycle <= rec.response_cycle &&
          (!other.done || other.done_cycle > rec.response_cycle)) begin
        backlog++;
      end
    end
    if (backlog > backlog_worst) backlog_worst = backlog;
  end
  check(latency_count == inserts, $sformatf("%0d of %0d inserts completed", latency_count,
                                            inserts));
  check(backlog_worst <= INSERT_BACKLOG, $sformatf(
        "a doorbell found %0d commands queued or executing, bound %0d", backlog_worst,
        INSERT_BACKLOG));
  reg_check(REG_DB_REFUSED, 32'h0, "DB_REFUSED after the insert stream");
  reg_check(REG_ERROR, 32'h0, "ERROR after the insert stream");
  note($sformatf({"FULL under line rate: %0d inserts, mean %0d cycles, worst %0d cycles ",
                  "(doorbell response to posting), worst %0d cycles alone, backlog worst %0d"},
                 latency_count, (latency_count == 0) ? 0 : latency_total / latency_count,
                 latency_worst, service_worst, backlog_worst));
  print_latency();

  // every flow of the bank and every refused flow once, at line rate
  foreach (refused[idx]) begin
    check(model.lookup(key_of(refused[idx], 0), model.version) == null &&
            model.lookup(key_of(refused[idx], 1), model.version) == null, $sformatf(
          "refused flow %0d matches a rule in the model", idx));
  end
  u_host.max_outstanding = 6;
  check_latency = 1'b0;
  foreach (fill[idx]) begin
    inv_frame_spec_t spec;
    spec = fill[idx].spec;
    spec.length = 64;
    send_frame(make_frame(idx % 2, spec));
    if (idx % 64 == 63) while (u_rx0.pending.size() > 32 || u_rx1.pending.size() > 32) @(posedge clk);
  end
  foreach (refused[idx]) begin
    inv_frame_spec_t spec;
    spec = refused[idx];
    spec.length = 65;
    send_frame(make_frame(idx % 2, spec));
  end
  settle();

  // counters of every rule of the bank, exact since the ports are idle
  foreach (fill[idx]) begin
    inv_cmd_t cmd;
    inv_cmd_rec rec;
    check(model.counter_of(fill[idx].rule_id).packets_low > 0, $sformatf(
          "rule %0d of the full bank was not hit", fill[idx].rule_id));
    cmd = blank_cmd(CMD_STATS_READ);
    cmd.rule_id = RULE_ID_W'(fill[idx].rule_id);
    u_host.send(cmd, rec);
  end
  u_host.wait_all(100000);
  check_flow_stats();
  settle();
endtask

// =============================================================================
// register_map
// =============================================================================
// Every offset of the 12-bit space is read at the reset values and again
// with the queues full, a completion and an event at their heads, an error
// latched and the counters moved. Every read-write register is written with
// patterns, and every read-only and unmapped offset is written. Most
// accesses carry random address bits 1:0, strobes and protection bits.
task automatic test_register_map();
  inv_reg_map_t expected;
  inv_reg_map_t held;
  inv_cmd_rec stats;
  inv_cmd_rec idle;
  inv_cmd_rec rec;
  inv_cmd_t cmd;
  logic [31:0] config_value;
  logic [31:0] value;
  logic [1:0] resp;
  int unsigned idle_id;
  int unsigned rung;
  int hot;
  longint start;
  config_value = {
    15'h0, 1'b0, 4'(TCAM_SLICE_BITS), 4'($clog2(TCAM_ENTRIES)), 4'($clog2(BANK_ENTRIES)),
    4'(NUM_BANKS)
  };
  start_up();
  u_host.poll_enable = 1'b0;

  // reset values
  expected = u_host.idle_values(2, config_value);
  u_host.sweep_reads(expected, 2, 1'b0, rng, "after reset");
  u_host.sweep_reads(expected, 2, 1'b1, rng, "after reset, odd accesses");

  // read-write and staging registers
  u_host.check_read_write(2, rng, expected);
  u_host.check_doorbell_staging(2, rng, expected);
  u_host.sweep_reads(expected, 2, 1'b1, rng, "after the read-write checks");

  // reset values again for the traffic below
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);
  u_host.reg_write(REG_AGE_TICK, 32'h0);
  u_host.reg_write(REG_RESERVE, 32'h3);
  set_miss_cfg(1'b1, 8'h00, 1'b1, 8'h00);
  set_tokens(0, 16, 8);
  set_tokens(1, 16, 8);
  u_host.staged.delete();
  u_host.poll_enable = 1'b1;

  // counters moved by frames, and one idle rule that reports its expiry
  setup_profiles();
  install_flows(2 * NUM_BANKS, 1'b1, 25);
  offer_traffic(0, 100, '{60, 64, 200}, 20);
  offer_traffic(1, 100, '{60, 64, 200}, 20);
  settle();
  idle_id = alloc_rule();
  idle_rule(alloc_slot(), idle_id, 1, idle);
  u_host.reg_write(REG_AGE_TICK, 32'h1);
  start = cycle;
  do begin
    repeat (100) @(posedge clk);
    u_host.reg_read(REG_STATUS, value);
  end while (value[STATUS_EVT_LEVEL+:5] == 0 && cycle - start < 3 * age_pass_bound() + 1000);
  check(value[STATUS_EVT_LEVEL+:5] == 1, $sformatf("STATUS %h waiting for one expiry event", value
        ));
  u_host.reg_write(REG_AGE_TICK, 32'h0);

  // a STATS_READ of a hit rule at the head of a full completion queue, the
  // command FIFO full behind it and one doorbell refused
  hot = -1;
  foreach (flow_pool[idx]) begin
    if (hot < 0 && flow_pool[idx].rec.status == ST_OK &&
        model.counter_of(flow_pool[idx].rule_id).packets_low > 0) begin
      hot = idx;
    end
  end
  check(hot >= 0, "no rule was hit");
  if (hot < 0) hot = 0;
  u_host.wait_all(20000);
  u_host.poll_enable = 1'b0;
  cmd = blank_cmd(CMD_STATS_READ);
  cmd.rule_id = RULE_ID_W'(flow_pool[hot].rule_id);
  u_host.issue(cmd, stats, resp);
  rung = 1;
  do begin
    u_host.issue(blank_cmd(CMD_NOP), rec, resp);
    if (resp == 2'b00) rung++;
  end while (resp == 2'b00 && rung < 40);
  check(resp == 2'b10 && (rung == 24 || rung == 25), $sformatf(
        "doorbell %0d answered %0d with the queues full", rung + 1, resp));
  repeat (100) @(posedge clk);

  // the state every later check compares against
  u_host.read_mapped(2, held, "queues full");
  check(held[REG_STATUS] == 32'h0001_1007, $sformatf(
        "STATUS %h with both queues holding entries and the command FIFO full",
        held[REG_STATUS]));
  check(held[REG_IRQ_STATUS] == 32'h7 && held[REG_ERROR] == 32'h1 &&
            held[REG_DB_REFUSED] == 32'h1 && held[REG_EVT_DROPS] == 32'h0, $sformatf(
        "IRQ_STATUS %h ERROR %h DB_REFUSED %h EVT_DROPS %h", held[REG_IRQ_STATUS],
        held[REG_ERROR], held[REG_DB_REFUSED], held[REG_EVT_DROPS]));
  check(held[REG_CPL_HEAD] == {stats.cmd.tag, 4'h0, 4'd0, 4'd8, 4'h1} &&
            held[REG_CPL_DATA0_L] != 0, $sformatf(
        "CPL_HEAD %h CPL_DATA0_L %h for the STATS_READ of a hit rule, tag %h",
        held[REG_CPL_HEAD], held[REG_CPL_DATA0_L], stats.cmd.tag));
  check(held[REG_EVT_HEAD] == 32'h11 && held[REG_EVT_RULE] == idle_id &&
            held[REG_EVT_INFO] == 0, $sformatf(
        "EVT_HEAD %h EVT_RULE %h EVT_INFO %h for the expiry of rule %0d", held[REG_EVT_HEAD],
        held[REG_EVT_RULE], held[REG_EVT_INFO], idle_id));
  check(held[REG_CNT_BASE] != 0 && held[REG_CNT_BASE+REG_CNT_STRIDE] != 0,
        "frame counters still zero");

  // reads, then writes to every read-only and unmapped offset
  u_host.sweep_reads(held, 2, 1'b1, rng, "queues full, odd accesses");
  u_host.check_read_only(2, rng, held);
  u_host.check_unmapped_writes(2, rng, held);
  u_host.sweep_reads(held, 2, 1'b0, rng, "queues full, after the writes");

  // ERROR clears by a one, whatever the strobes
  u_host.rule_write(REG_ERROR, 32'h0, 1'b1, rng, 2'b00, "ERROR");
  reg_check(REG_ERROR, 32'h1, "ERROR after a write of 0");
  u_host.rule_write(REG_ERROR, 32'hFFFF_FFFE, 1'b1, rng, 2'b00, "ERROR");
  reg_check(REG_ERROR, 32'h1, "ERROR after a write of ones but bit 0");
  u_host.u_master.write_attr(REG_ERROR | 12'h3, 32'h1, 4'h0, 3'h7, resp);
  check(resp == 2'b00, $sformatf("ERROR write without strobes: response %0d", resp));
  reg_check(REG_ERROR, 32'h0, "ERROR after a write of 1 without strobes");
  reg_check(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS with the error cleared");

  // a pop without strobes
  u_host.u_master.write_attr(REG_EVT_POP | 12'h1, 32'h0, 4'h0, 3'h5, resp);
  check(resp == 2'b00, $sformatf("EVT_POP write without strobes: response %0d", resp));
  reg_check(REG_EVT_HEAD, 32'h0, "EVT_HEAD after the pop");
  reg_check(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS with the event popped");

  // the poller takes every completion, the STATS_READ against its window
  u_host.poll_enable = 1'b1;
  u_host.wait_all(200000);
  reg_check(REG_STATUS, 32'h1, "STATUS after every completion was taken");
  reg_check(REG_DB_REFUSED, 32'h1, "DB_REFUSED at the end");
  offer_traffic(0, 100, '{60, 64, 200}, 20);
  offer_traffic(1, 100, '{60, 64, 200}, 20);
  settle();
  check_flow_stats();
  u_host.check_idle_queues();
endtask

// =============================================================================
// reset_doorbell
// =============================================================================
// Reset in mid-frame with commands queued, then a doorbell in the first
// cycle after the release. The staging registers hold their reset value
// then, so the command is a NOP with tag 0 and completes BAD_ARG once the
// sweep has ended. A second doorbell, rung during the sweep, completes after
// it. Commands queued before the reset leave no completion.
task automatic test_reset_doorbell();
  inv_cmd_rec rec;
  logic [31:0] value;
  logic [1:0] resp;
  logic [15:0] second_tag;
  int unsigned rung;
  longint rise;
  longint ready_done;
  longint busy_offered;
  longint first_irq;
  longint start;
  inv_bus_req first_write;
  inv_bus_req head_read;
  inv_bus_req status_read;
  start_up();
  setup_profiles();
  install_flows(2 * NUM_BANKS, 1'b1, 25);
  offer_traffic(0, frames_or(400), '{60, 64, 200, 1500}, 10);
  offer_traffic(1, frames_or(400), '{60, 64, 200, 1500}, 10);

  // completions left in their queue until a doorbell is refused
  u_host.poll_enable = 1'b0;
  rung = 0;
  do begin
    u_host.issue(blank_cmd(CMD_NOP), rec, resp);
    if (resp == 2'b00) rung++;
  end while (resp == 2'b00 && rung < 40);
  check(resp == 2'b10, $sformatf("doorbell %0d answered %0d with the queues full", rung + 1, resp));

  // reset in mid-frame on both ports
  while (!(rx_tvalid[0] && !rx_tlast[0] && rx_tvalid[1] && u_host.u_master.idle())) begin
    @(posedge clk);
  end
  u_rx0.flush();
  u_rx1.flush();
  rst_n <= 1'b0;
  repeat (5) @(posedge clk);
  wait_sources();
  scoreboard_reset();

  // the doorbell in the first cycle after the release
  release_request = 1'b1;
  wait (release_pending);
  rise = release_cycle;
  u_host.u_master.write_from(REG_DOORBELL, rng.next(), rise, first_write);
  check(reset_rise_cycle == rise && first_offers[1:0] == 2'b11, $sformatf(
        "reset rose at %0d, planned %0d, with awvalid, wvalid %b", reset_rise_cycle, rise,
        first_offers[1:0]));
  check(first_write.offered == rise && first_write.accepted >= rise + 2 &&
            first_write.resp == 2'b00, $sformatf(
        "DOORBELL write offered at %0d, accepted at %0d, response %0d, reset rose at %0d",
        first_write.offered, first_write.accepted, first_write.resp, rise));

  // the cpl cause and a second command, rung during the sweep
  second_tag = 16'(rng.next()) | 16'h1;
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1);
  u_host.reg_write(REG_CMD_CTRL, {second_tag, 8'h00, 8'h09});
  u_host.reg_write(REG_DOORBELL, rng.next());

  // no completion while the sweep runs; CPL_HEAD is read before STATUS
  busy_offered = -1;
  ready_done = -1;
  start = cycle;
  do begin
    u_host.u_master.read_from(REG_CPL_HEAD, 0, head_read);
    u_host.u_master.read_from(REG_STATUS, 0, status_read);
    if (status_read.data[STATUS_READY]) begin
      ready_done = status_read.done;
    end else begin
      busy_offered = status_read.offered;
      check(head_read.data == 32'h0 && status_read.data == 32'h4, $sformatf(
            "CPL_HEAD %h then STATUS %h during the sweep with two commands queued",
            head_read.data, status_read.data));
    end
  end while (ready_done < 0 && cycle - start < 4 * RULE_IDS + 1000);
  check(busy_offered >= 0 && ready_done >= 0 && ready_done - rise <= 2 + RULE_IDS + 64 + 64,
        $sformatf("STATUS.ready read 0 until %0d and 1 at %0d, reset rose at %0d", busy_offered,
                  ready_done, rise));

  // both complete BAD_ARG in doorbell order, after the sweep
  start = cycle;
  do u_host.reg_read(REG_STATUS, value); while (value[STATUS_CPL_LEVEL+:5] < 2 &&
                                                  cycle - start < 4000);
  check(value == 32'h0000_0201, $sformatf("STATUS %h with both completions posted", value));
  reg_check(REG_CPL_HEAD, 32'h0000_0501, "completion of the doorbell of the first cycle");
  for (int word = 0; word < 4; word++) begin
    reg_check(REG_CPL_DATA0_L + ADDR_W'(4 * word), 32'h0, "data of a BAD_ARG completion");
  end
  u_host.reg_write(REG_CPL_POP, 32'h1);
  reg_check(REG_CPL_HEAD, {second_tag, 4'h0, 4'd5, 4'd9, 4'h1},
            "completion of the doorbell rung during the sweep");
  u_host.reg_write(REG_CPL_POP, 32'h1);
  first_irq = -1;
  foreach (irq_rises[idx]) if (first_irq < 0 && irq_rises[idx] > rise) first_irq = irq_rises[idx];
  check(first_irq > busy_offered, $sformatf(
        "irq_o rose at %0d, STATUS.ready read 0 at %0d", first_irq, busy_offered));
  note($sformatf("reset rose at %0d, doorbell accepted at %0d, ready by %0d, irq_o at %0d", rise,
                 first_write.accepted, ready_done, first_irq));

  // nothing queued before the reset completes later
  repeat (2000) @(posedge clk);
  reg_check(REG_CPL_HEAD, 32'h0, "CPL_HEAD after both completions were popped");
  reg_check(REG_STATUS, 32'h1, "STATUS after both completions were popped");
  reg_check(REG_ERROR, 32'h0, "ERROR after the reset");
  reg_check(REG_DB_REFUSED, 32'h0, "DB_REFUSED after the reset");

  // normal operation with new rules
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);
  u_host.poll_enable = 1'b1;
  resync_ports();
  setup_profiles();
  flow_pool.delete();
  install_flows(2 * NUM_BANKS, 1'b1, 25);
  offer_traffic(0, 200, '{60, 64, 200, 1500}, 10);
  offer_traffic(1, 200, '{60, 64, 200, 1500}, 10);
  settle();
  check_flow_stats();
  u_host.check_idle_queues();
endtask
