// =============================================================================
// tb_fce_lookup_tests.svh : test sequences of the lookup testbench
// =============================================================================

// =============================================================================
// Rule helpers
// =============================================================================
typedef struct {
  inv_key_t    key;
  int unsigned rule_id;
  int          unit;     // bank, or -1 for ternary
  int unsigned slot;
  inv_cmd_rec  rec;
} rule_t;

rule_t rules[$];

function automatic int unsigned alloc_rule();
  int unsigned rule_id;
  rule_id = next_rule_id;
  next_rule_id = (next_rule_id + 1) % RULE_IDS;
  if (next_rule_id == 0) next_rule_id = 1;
  return rule_id;
endfunction

task automatic exact_cmd(input inv_opcode_e opcode, input int unsigned bank, input inv_key_t value,
                         input int unsigned rule_id, input int unsigned prio,
                         input inv_action_t action, input int unsigned timeout,
                         output inv_cmd_rec rec);
  inv_cmd_t cmd;
  cmd         = blank_cmd(opcode);
  cmd.bank    = BANK_W'(bank);
  cmd.key     = value;
  cmd.rule_id = RULE_ID_W'(rule_id);
  cmd.prio    = PRIO_W'(prio);
  cmd.action  = action;
  cmd.timeout = TIMEOUT_W'(timeout);
  u_host.send(cmd, rec);
endtask

task automatic tcam_cmd(input inv_opcode_e opcode, input int unsigned slot, input inv_key_t value,
                        input inv_key_t mask, input int unsigned rule_id, input int unsigned prio,
                        input inv_action_t action, input int unsigned timeout, input bit retire_en,
                        input int unsigned retire_slot, output inv_cmd_rec rec);
  inv_cmd_t cmd;
  cmd             = blank_cmd(opcode);
  cmd.slot        = TSLOT_W'(slot);
  cmd.key         = value;
  cmd.mask        = mask;
  cmd.rule_id     = RULE_ID_W'(rule_id);
  cmd.prio        = PRIO_W'(prio);
  cmd.action      = action;
  cmd.timeout     = TIMEOUT_W'(timeout);
  cmd.retire_en   = retire_en;
  cmd.retire_slot = TSLOT_W'(retire_slot);
  u_host.send(cmd, rec);
endtask

function automatic inv_key_t random_mask();
  return stim.random_mask();
endfunction

// a slot the model holds invalid, or a random one when none is
function automatic int unsigned free_slot();
  int unsigned start;
  start = rng.below(TCAM_ENTRIES);
  for (int unsigned step = 0; step < TCAM_ENTRIES; step++) begin
    int unsigned slot;
    slot = (start + step) % TCAM_ENTRIES;
    if (model.tcam_find(slot, model.version) == null) return slot;
  end
  return start;
endfunction

// a rule on a random key, in a random bank or slot
task automatic add_rule(input int unsigned tcam_percent, input int unsigned timeout,
                        output rule_t rule);
  inv_cmd_rec rec;
  rule.key     = random_key();
  rule.rule_id = alloc_rule();
  if (rng.chance(tcam_percent)) begin
    rule.unit = -1;
    rule.slot = rng.chance(80) ? free_slot() : rng.below(TCAM_ENTRIES);
    tcam_cmd(CMD_TCAM_WRITE, rule.slot, rule.key, random_mask(), rule.rule_id, rng.below(1000),
             random_action(), timeout, 1'b0, 0, rec);
  end else begin
    rule.unit = rng.below(NUM_BANKS);
    rule.slot = 0;
    exact_cmd(CMD_EXACT_INSERT, rule.unit, rule.key, rule.rule_id, rng.below(1000), random_action(),
              timeout, rec);
  end
  rule.rec = rec;
endtask

task automatic install_rules(input int unsigned count, input int unsigned tcam_percent);
  for (int idx = 0; idx < int'(count); idx++) begin
    rule_t rule;
    add_rule(tcam_percent, 0, rule);
    rules.push_back(rule);
    if (u_host.outstanding.size() > 5) u_host.wait_all(100000);
  end
  u_host.wait_all(100000);
endtask

task automatic check_rule_stats();
  foreach (rules[idx]) begin
    if (rules[idx].rec != null && rules[idx].rec.done && rules[idx].rec.status == ST_OK) begin
      check_stats(rules[idx].rule_id);
    end
  end
endtask

// keys of the installed rules with random ones mixed in
task automatic offer_keys(input int unsigned count, input int unsigned random_percent);
  for (int idx = 0; idx < int'(count); idx++) begin
    inv_key_t value;
    if (rules.size() == 0 || rng.chance(random_percent)) value = random_key();
    else value = rules[rng.below(rules.size())].key;
    offer_key(value, 60 + rng.below(9000));
  end
endtask

// A TCAM_WRITE without retire is also held to TCAM_WRITE_BOUND, from its
// doorbell response to the rise of irq_o, which comes at most IRQ_DELAY
// cycles after the posting. Callers enable only the cpl cause.
task automatic check_bound(input inv_cmd_rec rec, input longint bound, input string what);
  check(rec.done && rec.latency() <= bound, $sformatf(
        "%s %s took %0d cycles, bound %0d", what, rec.cmd.opcode.name(), rec.latency(), bound));
  if (rec.cmd.opcode == CMD_TCAM_WRITE && !rec.cmd.retire_en) begin
    longint rise;
    rise = -1;
    foreach (irq_rises[idx]) begin
      if (rise < 0 && irq_rises[idx] >= rec.accept_cycle &&
          irq_rises[idx] <= rec.done_cycle + IRQ_DELAY) begin
        rise = irq_rises[idx];
      end
    end
    check(rec.done && rise >= 0 && rise - rec.response_cycle <= TCAM_WRITE_BOUND + IRQ_DELAY,
          $sformatf("%s TCAM_WRITE: irq_o rose %0d cycles after its doorbell response, bound %0d",
                    what, (rise < 0) ? -1 : rise - rec.response_cycle, TCAM_WRITE_BOUND));
  end
endtask

// STATS_READ alone in the command path, timed from its doorbell response
// to the rise of irq_o with only the cpl cause enabled
task automatic timed_stats_read(input int unsigned rule_id, input bit clear, output inv_cmd_rec rec,
                                output longint latency);
  stats_read(rule_id, clear, rec);
  latency = posted_cycle(rec) - rec.response_cycle;
  check(rec.done && latency <= STATS_READ_BOUND + IRQ_DELAY, $sformatf(
        "STATS_READ of rule %0d posted %0d cycles after its doorbell response, bound %0d",
        rule_id, latency, STATS_READ_BOUND));
endtask

// Runs aging with passes back to back until a control rule (timeout 1,
// never hit) has been reported twice, re-armed in between, so at least one
// whole pass has visited every rule ID. Other events are returned.
task automatic age_one_pass(input int unsigned slot, input int unsigned rule_id,
                            ref inv_evt_t others[$]);
  inv_cmd_rec rec;
  inv_cmd_t cmd;
  inv_evt_t events[$];
  longint seen[$];
  int unsigned reports;
  longint start;
  tcam_cmd(CMD_TCAM_WRITE, slot, '1, '1, rule_id, 1, forward_action(1), 1, 1'b0, 0, rec);
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_OK, $sformatf("control rule write: %s", rec.status.name()));
  cmd = rec.cmd;
  cmd.opcode = CMD_TCAM_MODIFY;
  u_host.reg_write(REG_AGE_TICK, 1);
  reports = 0;
  start = cycle;
  while (reports < 2 && cycle - start < 3 * PASS_BOUND) begin
    repeat (EVENT_POLL) @(posedge clk);
    events.delete();
    seen.delete();
    read_events(events, seen);
    foreach (events[idx]) begin
      if (events[idx].rule_id == rule_id) begin
        reports++;
        if (reports == 1) begin
          u_host.run(cmd, rec);
          check(rec.status == ST_OK, $sformatf("control rule re-arm: %s", rec.status.name()));
        end
      end else begin
        others.push_back(events[idx]);
      end
    end
  end
  check(reports >= 2, $sformatf(
        "control rule reported %0d times in %0d cycles of back to back passes", reports,
        cycle - start));
  u_host.reg_write(REG_AGE_TICK, 0);
  cmd.opcode = CMD_TCAM_DELETE;
  u_host.run(cmd, rec);
endtask

// =============================================================================
// smoke
// =============================================================================
task automatic test_smoke();
  logic [31:0] value;
  logic [1:0] resp;
  start_up();
  model_self_check();
  reg_check(REG_ID, ID_READ, "ID");
  reg_check(REG_CONFIG, {
            15'h0,
            1'b1,
            4'(TCAM_SLICE_BITS),
            4'($clog2(TCAM_ENTRIES)),
            4'($clog2(BANK_ENTRIES)),
            4'(NUM_BANKS)
            }, "CONFIG");
  reg_check(REG_RESERVE, 32'h3, "RESERVE reset");
  u_host.reg_write(REG_MISS_CFG, 32'h0055_00AA);
  reg_check(REG_MISS_CFG, 32'h0055_00AA, "MISS_CFG read back");
  u_host.u_master.read_resp(12'h140, value, resp);
  check(resp == 2'b10 && value == 0, "port 1 counters must be unmapped in the lookup variant");
  u_host.u_master.write_resp(12'h05C, 32'h1, resp);
  check(resp == 2'b10, "unmapped write must give SLVERR");
  u_host.u_master.write_resp(REG_ID, 32'h1, resp);
  check(resp == 2'b00, "write to a read-only register must give OKAY");
  reg_check(REG_ID, ID_READ, "ID after a write");
  u_host.check_idle_queues();

  watch_reserve(3);
  setup_profiles();
  install_rules(6 * NUM_BANKS + 6, 40);
  offer_keys(500, 30);
  settle();
  check_rule_stats();
  check(
      watched_cycles > 0 && ready_cycles * 3 >= (watched_cycles - 3) * 2 &&
          ready_cycles * 3 <= (watched_cycles + 3) * 2,
      $sformatf("key_ready high in %0d of %0d cycles with RESERVE 3", ready_cycles, watched_cycles
      ));

  // an idle rule expires once, at its first visit, with no keys offered
  begin
    inv_cmd_rec rec;
    inv_evt_t events[$];
    longint seen[$];
    longint inserted;
    int unsigned tick;
    // a tick shorter than a pass, so passes run back to back and the first
    // visit comes within two of them
    tick = RULE_IDS;
    u_host.reg_write(REG_AGE_TICK, tick);
    tcam_cmd(CMD_TCAM_WRITE, free_slot(), '1, '1, RULE_IDS - 3, 1, random_action(), 1, 1'b0, 0,
             rec);
    u_host.wait_done(rec, 5000);
    inserted = rec.done_cycle;
    while (events.size() == 0 && cycle - inserted < tick + 2 * PASS_BOUND + 1000) begin
      repeat (200) @(posedge clk);
      read_events(events, seen);
    end
    check(
        events.size() == 1 && events[0].kind == EVT_EXPIRY && events[0].rule_id == RULE_IDS - 3 &&
            events[0].info == 0,
        $sformatf(
        "idle rule with timeout 1: %0d events within %0d cycles, first kind %0d rule %0d",
        events.size(),
        cycle - inserted,
        (events.size() > 0) ? events[0].kind : 0,
        (events.size() > 0) ? events[0].rule_id : 0
        ));
    if (events.size() > 0)
      note($sformatf("idle rule expired %0d cycles after its insert", seen[0] - inserted));
    // reported once only
    events.delete();
    age_one_pass(free_slot(), RULE_IDS - 5, events);
    check(events.size() == 0, $sformatf("%0d more events for a reported rule", events.size()));

    // the event queue read empty after its pops
    begin
      bit checked;
      u_host.reg_write(REG_AGE_TICK, 32'h0);
      checked = 1'b0;
      for (int attempt = 0; attempt < 8 && !checked; attempt++) begin
        read_events(events, seen);
        u_host.check_empty_events(checked);
      end
      check(checked, "the event queue was never read empty after aging stopped");
    end
  end
  check(u_host.stale_checks > 0,
        "the completion data registers were never read empty after a completion with data");
endtask

// =============================================================================
// worked_example
// =============================================================================
// The example OpenFlow table and packets of the FlowCache thesis, section
// 2.3, tables 2 and 3. Its MAC addresses are 24 bits and its IP addresses 4
// bits, taken here as the leading bits of the full fields. A field given
// in full matches those leading bits, and a trailing * widens the prefix.
task automatic test_worked_example();
  inv_key_t packet1;
  inv_key_t packet2;
  inv_key_t value;
  inv_key_t mask;
  inv_cmd_rec rec;
  inv_action_t action[6];
  start_up();
  watch_reserve(3);
  for (int idx = 1; idx <= 5; idx++) begin
    action[idx] = '0;
    action[idx].kind = ACT_FORWARD;
    action[idx].queue = QUEUE_W'(idx);
  end

  // packet 1: port 2, 00:02:A0, 00:32:04, 0x8100, VLAN 7 prio 2,
  // 1000 -> 1101, TCP, TOS 4, ports 5 and 68
  packet1 = '0;
  packet1.in_port = 16'd2;
  packet1.eth_src = 48'h0002A0_000000;
  packet1.eth_dst = 48'h003204_000000;
  packet1.eth_type = 16'h8100;
  packet1.vlan_id = 12'd7;
  packet1.vlan_pcp = 3'd2;
  packet1.ip_src = ipv4_mapped(32'h8000_0000);
  packet1.ip_dst = ipv4_mapped(32'hD000_0000);
  packet1.ip_proto = PROTO_TCP;
  packet1.ip_tos = 6'd4;
  packet1.l4_src = 16'd5;
  packet1.l4_dst = 16'd68;

  // packet 2: port 5, 17:66:A4, 0A:99:B3, 0x8000, VLAN 6 prio 1,
  // 1111 -> 0000, TCP, TOS 3, ports 22 and 1080
  packet2 = '0;
  packet2.in_port = 16'd5;
  packet2.eth_src = 48'h1766A4_000000;
  packet2.eth_dst = 48'h0A99B3_000000;
  packet2.eth_type = 16'h8000;
  packet2.vlan_id = 12'd6;
  packet2.vlan_pcp = 3'd1;
  packet2.ip_src = ipv4_mapped(32'hF000_0000);
  packet2.ip_dst = ipv4_mapped(32'h0000_0000);
  packet2.ip_proto = PROTO_TCP;
  packet2.ip_tos = 6'd3;
  packet2.l4_src = 16'd22;
  packet2.l4_dst = 16'd1080;

  // rule 5 has every field given, so it sits in bank 0 with every field
  // enabled and the 3-bit IP prefixes; rule 3 in bank 1 by port and a
  // 3-bit destination prefix; rules 1, 2 and 4 in the ternary table
  set_profile(0, '1, 96 + 3, 96 + 3, 32'h0000_0005);
  set_profile(1, fields('{FLD_IN_PORT, FLD_IP_DST}), 0, 96 + 3, 32'h0000_0003);

  // rule 1: port 1, 00:03:FF, *, 0x8100, VLAN 15, *, 1101, 000*, TCP, 5, 5, 68
  value = '0;
  value.in_port = 16'd1;
  value.eth_src = 48'h0003FF_000000;
  value.eth_type = 16'h8100;
  value.vlan_id = 12'd15;
  value.ip_src = ipv4_mapped(32'hD000_0000);
  value.ip_dst = ipv4_mapped(32'h0000_0000);
  value.ip_proto = PROTO_TCP;
  value.ip_tos = 6'd5;
  value.l4_src = 16'd5;
  value.l4_dst = 16'd68;
  mask = field_mask(
      fields(
          '{
              FLD_IN_PORT,
              FLD_ETH_TYPE,
              FLD_VLAN_ID,
              FLD_IP_SRC,
              FLD_IP_DST,
              FLD_IP_PROTO,
              FLD_IP_TOS,
              FLD_L4_SRC,
              FLD_L4_DST
          }
      ),
      96 + 4,
      96 + 3
  );
  mask.eth_src = 48'hFFFFFF_000000;
  tcam_cmd(CMD_TCAM_WRITE, 1, value, mask, 1, 50, action[1], 0, 1'b0, 0, rec);

  // rule 2: *, 07:06:33, *, 0x8000, *, 3, *, *, UDP, *, 10, *
  value = '0;
  value.eth_src = 48'h070633_000000;
  value.eth_type = 16'h8000;
  value.vlan_pcp = 3'd3;
  value.ip_proto = PROTO_UDP;
  value.l4_src = 16'd10;
  mask = field_mask(fields('{FLD_ETH_TYPE, FLD_VLAN_PCP, FLD_IP_PROTO, FLD_L4_SRC}), 0, 0);
  mask.eth_src = 48'hFFFFFF_000000;
  tcam_cmd(CMD_TCAM_WRITE, 2, value, mask, 2, 40, action[2], 0, 1'b0, 0, rec);

  // rule 3: port 2, destination 110*
  value = '0;
  value.in_port = 16'd2;
  value.ip_dst = ipv4_mapped(32'hC000_0000);
  exact_cmd(CMD_EXACT_INSERT, 1, value, 3, 30, action[3], 0, rec);

  // rule 4: port 2, destination 10**
  value = '0;
  value.in_port = 16'd2;
  value.ip_dst = ipv4_mapped(32'h8000_0000);
  mask = field_mask(fields('{FLD_IN_PORT, FLD_IP_DST}), 0, 96 + 2);
  tcam_cmd(CMD_TCAM_WRITE, 4, value, mask, 4, 20, action[4], 0, 1'b0, 0, rec);

  // rule 5: port 5, 17:66:A4, 0A:99:B3, 0x8000, VLAN 6 prio 1, 111*, 000*,
  // TCP, 3, 22, 1080
  value = packet2;
  value.ip_src = ipv4_mapped(32'hE000_0000);
  exact_cmd(CMD_EXACT_INSERT, 0, value, 5, 10, action[5], 0, rec);
  u_host.wait_all(10000);
  foreach (u_host.history[idx]) begin
    check(u_host.history[idx].status == ST_OK, $sformatf(
          "worked example command %0d: %s", idx, u_host.history[idx].status.name()));
  end

  offer_key(packet1, 64);
  offer_key(packet2, 128);
  drain();
  check(u_keys.results.size() == 2, "two results expected");
  if (u_keys.results.size() == 2) begin
    check(
        u_keys.results[0].hit && u_keys.results[0].rule_id == 3 &&
            u_keys.results[0].action.queue == 3,
        $sformatf(
        "packet one gave hit %0d rule %0d, rule three expected",
        u_keys.results[0].hit,
        u_keys.results[0].rule_id
        ));
    check(
        u_keys.results[1].hit && u_keys.results[1].rule_id == 5 &&
            u_keys.results[1].action.queue == 5,
        $sformatf(
        "packet two gave hit %0d rule %0d, rule five expected",
        u_keys.results[1].hit,
        u_keys.results[1].rule_id
        ));
  end
  match_results();

  // each packet with one field changed, against the model
  for (int idx = 0; idx < 40; idx++) begin
    inv_key_t probe;
    probe = (idx % 2 == 0) ? packet1 : packet2;
    probe[SPEC_RESERVED+rng.below(KEY_W-SPEC_RESERVED)] ^= 1'b1;
    offer_key(probe, 64);
  end
  settle();
  for (int rule = 1; rule <= 5; rule++) check_stats(rule);
endtask

// =============================================================================
// reserve_updates
// =============================================================================
// Times the aging pass under keys: with AGE_TICK = 1 the passes run back to
// back, and an idle rule re-armed at each of its expiries is reported once
// a pass, so the spacing of its events is the pass time.
task automatic measure_pass(input int unsigned passes, output longint worst, output longint mean,
                            output int unsigned intervals);
  inv_cmd_rec rec;
  inv_cmd_t cmd;
  inv_evt_t events[$];
  longint seen[$];
  longint last_event;
  longint total;
  longint start;
  int unsigned slot;
  int unsigned rule_id;
  slot = free_slot();
  rule_id = RULE_IDS - 4;
  tcam_cmd(CMD_TCAM_WRITE, slot, '1, '1, rule_id, 2, random_action(), 1, 1'b0, 0, rec);
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_OK, $sformatf("pass timing rule write: %s", rec.status.name()));
  cmd = rec.cmd;
  cmd.opcode = CMD_TCAM_MODIFY;
  u_host.reg_write(REG_AGE_TICK, 1);
  worst = 0;
  total = 0;
  intervals = 0;
  last_event = -1;
  start = cycle;
  while (intervals < passes && cycle - start < (passes + 2) * PASS_BOUND) begin
    if (u_keys.pending.size() < 1000) begin
      for (int idx = 0; idx < 2000; idx++) offer_key(rules[rng.below(rules.size())].key, 64);
    end
    repeat (EVENT_POLL) @(posedge clk);
    events.delete();
    seen.delete();
    read_events(events, seen);
    foreach (events[idx]) begin
      check(events[idx].kind == EVT_EXPIRY && events[idx].rule_id == rule_id, $sformatf(
            "event kind %0d rule %0d while timing passes", events[idx].kind, events[idx].rule_id));
      if (last_event >= 0) begin
        total += seen[idx] - last_event;
        if (seen[idx] - last_event > worst) worst = seen[idx] - last_event;
        intervals++;
      end
      last_event = seen[idx];
      // re-arm for the next pass
      u_host.run(cmd, rec);
      check(rec.status == ST_OK, $sformatf("re-arm of the timing rule: %s", rec.status.name()));
    end
  end
  mean = (intervals == 0) ? 0 : total / intervals;
  while (!u_keys.idle()) @(posedge clk);
  u_host.reg_write(REG_AGE_TICK, 0);
  cmd.opcode = CMD_TCAM_DELETE;
  u_host.run(cmd, rec);
endtask

task automatic test_reserve_updates();
  int unsigned tick;
  int unsigned passes;
  int unsigned duration;
  bit keys_done;
  inv_evt_t events[$];
  longint seen[$];
  longint inserted_idle;
  longint read_worst;
  int unsigned idle_rule;
  inv_cmd_rec rec;
  start_up();
  watch_reserve(3);
  setup_profiles();
  if (!$value$plusargs("tick=%d", tick)) tick = AGE_TICK_MIN;
  u_host.reg_write(REG_AGE_TICK, tick);
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_CPL);
  install_rules(8 * NUM_BANKS + 8, 30);

  // a rule that is never hit expires while keys come every cycle
  idle_rule = RULE_IDS - 2;
  tcam_cmd(CMD_TCAM_WRITE, free_slot(), '1, '1, idle_rule, 1, random_action(), 1, 1'b0, 0, rec);
  u_host.wait_done(rec, 5000);
  check(rec.status == ST_OK, $sformatf("idle rule write: %s", rec.status.name()));
  inserted_idle = rec.done_cycle;

  // keys at two in three cycles until the idle rule is reported, or for a
  // tick and a pass after its insert, and at least +keys= of them
  if (!$value$plusargs("keys=%d", duration)) duration = 20000;
  u_keys.offer_always();
  keys_done = 1'b0;
  read_worst = 0;
  fork
    begin
      int unsigned sent;
      sent = 0;
      while (!((sent >= duration && events.size() != 0) ||
               cycle - inserted_idle > tick + PASS_BOUND + 4000)) begin
        if (u_keys.pending.size() < 200) begin
          offer_keys(200, 20);
          sent += 200;
        end
        @(posedge clk);
      end
      while (!u_keys.idle()) @(posedge clk);
      keys_done = 1'b1;
    end
    begin
      // inserts, deletes, modifies and reads, each timed
      while (!keys_done) begin
        rule_t rule;
        inv_cmd_t cmd;
        add_rule(40, 0, rule);
        u_host.wait_done(rule.rec, 20000);
        if (rule.rec.status != ST_OK) continue;
        check_bound(rule.rec, COMMAND_BOUND, "under keys:");
        cmd = rule.rec.cmd;
        cmd.opcode = (rule.unit < 0) ? CMD_TCAM_MODIFY : CMD_EXACT_MODIFY;
        cmd.prio = PRIO_W'(rng.below(1000));
        cmd.action = random_action();
        u_host.run(cmd, rec);
        check_bound(rec, COMMAND_BOUND, "under keys:");
        begin
          longint latency;
          timed_stats_read(rule.rule_id, rng.chance(50), rec, latency);
          if (latency > read_worst) read_worst = latency;
        end
        cmd.opcode = (rule.unit < 0) ? CMD_TCAM_DELETE : CMD_EXACT_DELETE;
        u_host.run(cmd, rec);
        check_bound(rec, COMMAND_BOUND, "under keys:");
        repeat (rng.below(200)) @(posedge clk);
      end
    end
    begin
      while (!keys_done) begin
        read_events(events, seen);
        repeat (EVENT_POLL) @(posedge clk);
      end
    end
  join
  settle();
  read_events(events, seen);
  check_rule_stats();

  check(events.size() >= 1, $sformatf(
        "the idle rule did not expire within %0d cycles of its insert under keys every cycle",
        cycle - inserted_idle));
  if (events.size() == 0) begin
    // whether the scanner was only starved: the event after the keys stop
    longint stopped;
    stopped = cycle;
    while (events.size() == 0 && cycle - stopped < 2 * tick + 2 * PASS_BOUND) begin
      repeat (EVENT_POLL) @(posedge clk);
      read_events(events, seen);
    end
    note($sformatf(
         "without keys the idle rule %s %0d cycles after the keys stopped",
         (events.size() == 0) ? "had still not expired" : "expired",
         cycle - stopped
         ));
    events.delete();
  end
  foreach (events[idx]) begin
    check(
        events[idx].kind == EVT_EXPIRY && events[idx].rule_id == idle_rule &&
            seen[idx] - inserted_idle <= tick + PASS_BOUND + EVENT_POLL + 50,
        $sformatf(
        "event kind %0d rule %0d after %0d cycles (tick %0d, pass bound %0d)",
        events[idx].kind,
        events[idx].rule_id,
        seen[idx] - inserted_idle,
        tick,
        PASS_BOUND
        ));
  end
  check(events.size() <= 1, $sformatf("%0d events, only the idle rule may expire", events.size()));
  note($sformatf("keys accepted in %0d of %0d cycles", ready_cycles, watched_cycles));
  note($sformatf("STATS_READ under keys: worst %0d cycles, bound %0d", read_worst,
                 STATS_READ_BOUND));

  // pass time under keys, left out with +passes=0 at the largest point,
  // where the aging phase above already bounds the first pass
  if (!$value$plusargs("passes=%d", passes)) passes = 2;
  if (passes != 0) begin
    longint worst;
    longint mean;
    int unsigned intervals;
    u_keys.offer_always();
    measure_pass(passes, worst, mean, intervals);
    settle();
    check(intervals >= passes, $sformatf("only %0d pass intervals timed", intervals));
    check(worst <= PASS_BOUND + 2 * EVENT_POLL, $sformatf(
          "aging pass under keys took up to %0d cycles, bound %0d", worst, PASS_BOUND));
    check(intervals == 0 || mean + 2 * EVENT_POLL >= 2 * RULE_IDS, $sformatf(
          "aging pass of %0d cycles is shorter than 2 x RULE_IDS", mean));
    note($sformatf("aging pass under keys: mean %0d cycles, worst %0d cycles, bound %0d",
                   mean, worst, PASS_BOUND));
  end
endtask

// =============================================================================
// lane_toggle
// =============================================================================
task automatic test_lane_toggle();
  rule_t hot;
  inv_cmd_rec rec;
  bit keys_done;
  longint cleared_packets;
  longint cleared_bytes;
  longint total_bytes;
  int unsigned count;
  start_up();
  watch_reserve(3);
  setup_profiles();
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_CPL);
  // rule IDs from 100 up for the inserts, so none takes the hot rule's ID
  next_rule_id = 100;
  hot.key = random_key();
  hot.rule_id = 7;
  hot.unit = 0;
  // Rules added under the stream draw priorities below 1,000 and can match
  // the hot key, so the hot rule takes the highest priority to keep them off.
  exact_cmd(CMD_EXACT_INSERT, 0, hot.key, 7, (1 << PRIO_W) - 1, random_action(), 0, rec);
  u_host.wait_done(rec, 5000);

  // every other cycle, all on one rule
  count = 12000;
  total_bytes = 0;
  for (int idx = 0; idx < int'(count); idx++) begin
    int unsigned length;
    length = 64 + rng.below(1400);
    total_bytes += length;
    offer_key(hot.key, length);
  end
  u_keys.offer_alternate();
  cleared_packets = 0;
  cleared_bytes = 0;
  keys_done = 1'b0;
  fork
    begin
      while (!u_keys.idle()) @(posedge clk);
      keys_done = 1'b1;
    end
    begin
      while (!keys_done) begin
        rule_t rule;
        stats_read(7, 1'b1, rec);
        check_bound(rec, COMMAND_BOUND, "one rule hit every other cycle:");
        cleared_packets += rec.data0;
        cleared_bytes += rec.data1;
        add_rule(30, 0, rule);
        u_host.wait_done(rule.rec, 20000);
        check_bound(rule.rec, COMMAND_BOUND, "one rule hit every other cycle:");
        rules.push_back(rule);
        repeat (100 + rng.below(200)) @(posedge clk);
      end
    end
  join
  settle();
  stats_read(7, 1'b0, rec);
  check(cleared_packets + rec.data0 == count && cleared_bytes + rec.data1 == total_bytes, $sformatf(
        "rule hit %0d times for %0d bytes: %0d cleared + %0d left, %0d + %0d bytes",
        count,
        total_bytes,
        cleared_packets,
        rec.data0,
        cleared_bytes,
        rec.data1
        ));
endtask

// =============================================================================
// table_fill
// =============================================================================
task automatic test_table_fill();
  inv_cmd_rec  rec;
  int unsigned total_keys;
  int unsigned fill_banks;
  // +banks= fills only the first banks, to shorten the largest point
  if (!$value$plusargs("banks=%d", fill_banks) || fill_banks > NUM_BANKS) fill_banks = NUM_BANKS;
  start_up();
  watch_reserve(3);
  // every field enabled, so random keys stay distinct in every bank
  for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
    set_profile(bank, '1, 128, 128, 32'h5EED_0000 + bank);
  end
  u_host.poll_gap = 1;
  u_host.max_outstanding = 8;
  u_host.reg_write(REG_AGE_TICK, 4 * RULE_IDS);

  for (int bank = 0; bank < int'(fill_banks); bank++) begin
    inv_key_t keys[$];
    int unsigned placed;
    int unsigned scanned;
    int unsigned at_full;
    bit full;
    full = 1'b0;
    placed = 0;
    at_full = 0;
    scanned = u_host.history.size();
    while (!full) begin
      inv_key_t value;
      // random in key bits 127:64 only, so an insert stages two key words
      value = '0;
      value[127:64] = {rng.next(), rng.next()};
      // one action and priority per bank, so the staging registers that
      // change per insert are two key words and the rule ID
      exact_cmd(CMD_EXACT_INSERT, bank, value, bank * BANK_ENTRIES + placed + 1, 100 + bank,
                forward_action(bank), 0, rec);
      keys.push_back(value);
      // the first FULL ends the fill of this bank, and the inserts that
      // completed OK before it give the occupancy it was refused at
      while (!full && scanned < u_host.history.size() && u_host.history[scanned].done) begin
        if (u_host.history[scanned].status == ST_FULL) full = 1'b1;
        else if (u_host.history[scanned].status == ST_OK) at_full++;
        scanned++;
      end
      placed++;
      if (placed > BANK_ENTRIES + STASH_SLOTS + 16) begin
        fail($sformatf("bank %0d took %0d inserts without FULL", bank, placed));
        break;
      end
    end
    u_host.wait_all(100000);
    note($sformatf("bank %0d: %0d entries at its first FULL (%0d.%0d%%), %0d after the inserts in flight",
                   bank, at_full, at_full * 100 / BANK_ENTRIES, at_full * 1000 / BANK_ENTRIES % 10,
                   model.live_entries(bank)));
    check(full && at_full * 100 >= 90 * BANK_ENTRIES, $sformatf(
          "bank %0d full at %0d of %0d entries", bank, at_full, BANK_ENTRIES));

    // a refused insert leaves no trace: it misses and never expires
    foreach (u_host.history[idx]) begin
      if (u_host.history[idx].status == ST_FULL && u_host.history[idx].cmd.bank == bank) begin
        inv_cmd_t cmd;
        cmd = u_host.history[idx].cmd;
        cmd.timeout = 1;
        cmd.rule_id = RULE_ID_W'(RULE_IDS - 1 - bank);
        u_host.run(cmd, rec);
        check(rec.status == ST_FULL || rec.status == ST_OK, $sformatf(
              "insert retried after FULL: %s", rec.status.name()));
        if (rec.status == ST_OK) begin
          exact_cmd(CMD_EXACT_DELETE, bank, cmd.key, 0, 0, '0, 0, rec);
          u_host.wait_done(rec, 10000);
        end
        break;
      end
    end

    // every key placed still hits
    foreach (keys[idx]) offer_key(keys[idx], 64);
    settle();
  end

  // an insert of a present key changes nothing
  begin
    inv_key_t   present;
    inv_cmd_rec earlier;
    inv_cmd_rec later;
    present = '0;
    foreach (u_host.history[idx]) begin
      if (u_host.history[idx].status == ST_OK && u_host.history[idx].cmd.opcode == CMD_EXACT_INSERT) begin
        present = u_host.history[idx].cmd.key;
        stats_read(u_host.history[idx].cmd.rule_id, 1'b0, earlier);
        exact_cmd(CMD_EXACT_INSERT, u_host.history[idx].cmd.bank, present, 5, 1, random_action(), 1,
                  rec);
        u_host.wait_done(rec, 10000);
        check(rec.status == ST_EXISTS, $sformatf("insert of a present key: %s", rec.status.name()));
        offer_key(present, 100);
        settle();
        stats_read(u_host.history[idx].cmd.rule_id, 1'b0, later);
        check(later.data0 == earlier.data0 + 1, "counters of the present key were disturbed");
        break;
      end
    end
  end

  // no expiry event for any refused rule over a whole pass
  begin
    inv_evt_t events[$];
    longint   seen  [$];
    read_events(events, seen);
    age_one_pass(0, RULE_IDS - NUM_BANKS - 1, events);
    check(events.size() == 0, $sformatf(
          "%0d expiry events after refused inserts, first rule %0d",
          events.size(),
          (events.size() > 0) ? events[0].rule_id : 0
          ));
  end
endtask

// =============================================================================
// random
// =============================================================================
task automatic test_random();
  int unsigned rounds;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
  start_up();
  setup_profiles();

  // directed: retiring a slot that is already invalid changes nothing, so
  // the write completes OK and its slot matches
  begin
    inv_cmd_rec rec;
    inv_key_t value;
    int unsigned slot;
    int unsigned retired;
    value = random_key();
    slot = free_slot();
    retired = (slot + 1) % TCAM_ENTRIES;
    tcam_cmd(CMD_TCAM_WRITE, slot, value, full_mask(), alloc_rule(), 10, random_action(), 0, 1'b1,
             retired, rec);
    u_host.wait_done(rec, 5000);
    check(rec.status == ST_OK, $sformatf(
          "TCAM_WRITE slot %0d retiring invalid slot %0d: %s, OK expected",
          slot,
          retired,
          rec.status.name()
          ));
    offer_key(value, 64);
    settle();
  end

  install_rules(6 * NUM_BANKS + 12, 40);
  for (int round = 0; round < int'(rounds); round++) begin
    bit keys_done;
    int unsigned reserve;
    reserve = (round % 3 == 0) ? 3 : (round % 3 == 1) ? 0 : 2 + rng.below(6);
    watch_reserve(reserve);
    u_keys.offer_random((reserve == 0) ? 70 : 90);
    offer_keys(3000, 25);
    keys_done = 1'b0;
    fork
      begin
        while (!u_keys.idle()) @(posedge clk);
        keys_done = 1'b1;
      end
      begin
        while (!keys_done) begin
          inv_cmd_t cmd;
          inv_cmd_rec rec;
          rule_t target;
          target = rules[rng.below(rules.size())];
          cmd = target.rec.cmd;
          case (rng.below(
              9
          ))
            0, 1: begin
              rule_t rule;
              add_rule(40, rng.below(3), rule);
              rules.push_back(rule);
            end
            2: begin
              cmd.opcode = (target.unit < 0) ? CMD_TCAM_MODIFY : CMD_EXACT_MODIFY;
              cmd.prio   = PRIO_W'(rng.below(1000));
              cmd.action = random_action();
              u_host.send(cmd, rec);
            end
            3: begin
              cmd.opcode = (target.unit < 0) ? CMD_TCAM_DELETE : CMD_EXACT_DELETE;
              u_host.send(cmd, rec);
            end
            4: begin
              // a ternary match moved to another slot with the old retired
              cmd = blank_cmd(CMD_TCAM_WRITE);
              cmd.slot = TSLOT_W'(rng.below(TCAM_ENTRIES));
              cmd.key = random_key();
              cmd.mask = random_mask();
              cmd.rule_id = RULE_ID_W'(alloc_rule());
              cmd.prio = PRIO_W'(rng.below(1000));
              cmd.action = random_action();
              cmd.retire_en = 1'b1;
              cmd.retire_slot = TSLOT_W'(rng.below(TCAM_ENTRIES));
              u_host.send(cmd, rec);
            end
            5: stats_read(target.rule_id, rng.chance(30), rec);
            6: begin
              cmd = blank_cmd(CMD_PROFILE_SET);
              cmd.bank = BANK_W'(rng.below(NUM_BANKS + 1));
              cmd.profile.field_en = NUM_FIELDS'(rng.next());
              cmd.profile.src_prefix = 8'(rng.below(133));
              cmd.profile.dst_prefix = 8'(rng.below(133));
              cmd.profile.seed = rng.next();
              u_host.send(cmd, rec);
            end
            7: begin
              cmd = blank_cmd(inv_opcode_e'(rng.chance(50) ? 0 : 9 + rng.below(7)));
              u_host.send(cmd, rec);
            end
            default: begin
              cmd.opcode = (target.unit < 0) ? CMD_TCAM_WRITE : CMD_EXACT_INSERT;
              u_host.send(cmd, rec);
            end
          endcase
          while (u_host.outstanding.size() > 5) @(posedge clk);
          repeat (rng.below(60)) @(posedge clk);
        end
      end
    join
    settle();
  end
  u_keys.offer_always();
  watch_reserve(3);
  // counters of the rules last installed under their IDs
  check_rule_stats();
endtask

// =============================================================================
// counters_directed
// =============================================================================
// Reads a rule's counters while no key or command is in flight, so the
// model's count is exact and the read must equal it.
task automatic read_exact(input int unsigned rule_id, input bit clear, input string what);
  inv_cmd_rec rec;
  inv_counter counter;
  longint unsigned packets;
  longint unsigned bytes;
  counter = model.counter_of(rule_id);
  check(counter.exact(), $sformatf("%s: model count of rule %0d is not exact", what, rule_id));
  packets = counter.packets_low;
  bytes   = counter.bytes_low;
  stats_read(rule_id, clear, rec);
  check(rec.status == ST_OK && rec.data0 == packets && rec.data1 == bytes, $sformatf(
        "%s: rule %0d read %0d packets %0d bytes (%s), model %0d packets %0d bytes",
        what,
        rule_id,
        rec.data0,
        rec.data1,
        rec.status.name(),
        packets,
        bytes
        ));
endtask

// lengths with the extremes of key_len_i mixed in
function automatic int unsigned any_length();
  case (rng.below(8))
    0: return 0;
    1: return (1 << LEN_W) - 1;
    default: return rng.below(1 << LEN_W);
  endcase
endfunction

task automatic test_counters_directed();
  int unsigned keys_per_phase;
  rule_t hot;
  inv_cmd_rec rec;
  string phase_name[6];
  if (!$value$plusargs("keys=%d", keys_per_phase)) keys_per_phase = 3000;
  start_up();
  watch_reserve(3);
  setup_profiles();

  // two exact rules a bank and four ternary rules on full masks, all with
  // distinct priorities so each key has one winner
  for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
    for (int idx = 0; idx < 2; idx++) begin
      rule_t rule;
      rule.key = random_key();
      // The second key must differ from the first under the bank's profile,
      // because random keys are drawn from a small space.
      while (idx == 1 && model.masked_key(bank, rule.key, model.version)
             == model.masked_key(bank, rules[$].key, model.version)) begin
        rule.key = random_key();
      end
      rule.rule_id = alloc_rule();
      rule.unit = bank;
      rule.slot = 0;
      exact_cmd(CMD_EXACT_INSERT, bank, rule.key, rule.rule_id, 100 + 10 * rules.size(),
                random_action(), 0, rule.rec);
      rules.push_back(rule);
    end
  end
  for (int idx = 0; idx < 4; idx++) begin
    rule_t rule;
    rule.key = random_key();
    rule.rule_id = alloc_rule();
    rule.unit = -1;
    rule.slot = 3 * idx + 1;
    tcam_cmd(CMD_TCAM_WRITE, rule.slot, rule.key, full_mask(), rule.rule_id,
             100 + 10 * rules.size(), random_action(), 0, 1'b0, 0, rule.rec);
    rules.push_back(rule);
  end
  u_host.wait_all(100000);
  foreach (rules[idx]) begin
    check(rules[idx].rec.status == ST_OK, $sformatf(
          "rule %0d install: %s", rules[idx].rule_id, rules[idx].rec.status.name()));
  end

  phase_name = '{
      "every cycle the port allows, RESERVE 3",
      "every cycle, RESERVE 0",
      "two in three, RESERVE 0",
      "sparse, RESERVE 3",
      "bursts, RESERVE 3",
      "bursts, RESERVE 2"
  };
  for (int phase = 0; phase < 6; phase++) begin
    case (phase)
      0: begin
        watch_reserve(3);
        u_keys.offer_always();
      end
      1: begin
        watch_reserve(0);
        u_keys.offer_always();
      end
      2: begin
        watch_reserve(0);
        u_keys.offer_pattern(32'b011, 3);
      end
      3: begin
        watch_reserve(3);
        u_keys.offer_random(10);
      end
      4: begin
        watch_reserve(3);
        u_keys.offer_bursts(9, 4);
      end
      default: begin
        watch_reserve(2);
        u_keys.offer_bursts(7, 3);
      end
    endcase
    // runs of one rule's key with odd and even lengths, so successive hits
    // of a rule land on both lanes in every order
    for (int sent = 0; sent < int'(keys_per_phase);) begin
      inv_key_t value;
      int unsigned run_length;
      value = rng.chance(10) ? random_key() : rules[rng.below(rules.size())].key;
      run_length = 1 + rng.below(5);
      for (int idx = 0; idx < int'(run_length); idx++) offer_key(value, any_length());
      sent += run_length;
    end
    settle();
    foreach (rules[idx]) begin
      read_exact(rules[idx].rule_id, (phase % 2 == 1) && rng.chance(50), phase_name[phase]);
    end
  end

  // one rule hit by every key while its counters are read and cleared
  begin
    bit keys_done;
    longint cleared_packets;
    longint cleared_bytes;
    longint total_bytes;
    inv_action_t action;
    hot.key = random_key();
    hot.key.ip_proto = 8'd99;
    hot.rule_id = alloc_rule();
    hot.unit = 0;
    action = random_action();
    exact_cmd(CMD_EXACT_INSERT, 0, hot.key, hot.rule_id, 65535, action, 0, rec);
    u_host.wait_done(rec, 5000);
    check(rec.status == ST_OK, $sformatf("hot rule insert: %s", rec.status.name()));
    watch_reserve(3);
    u_keys.offer_bursts(12, 2);
    total_bytes = 0;
    for (int idx = 0; idx < int'(keys_per_phase); idx++) begin
      int unsigned length;
      length = any_length();
      total_bytes += length;
      offer_key(hot.key, length);
    end
    cleared_packets = 0;
    cleared_bytes = 0;
    keys_done = 1'b0;
    fork
      begin
        while (!u_keys.idle()) @(posedge clk);
        keys_done = 1'b1;
      end
      begin
        while (!keys_done) begin
          stats_read(hot.rule_id, 1'b1, rec);
          cleared_packets += rec.data0;
          cleared_bytes += rec.data1;
          repeat (50 + rng.below(300)) @(posedge clk);
        end
      end
    join
    settle();
    stats_read(hot.rule_id, 1'b0, rec);
    check(
        cleared_packets + rec.data0 == keys_per_phase &&
            cleared_bytes + rec.data1 == total_bytes,
        $sformatf(
        "hot rule hit %0d times for %0d bytes: %0d cleared + %0d left, %0d + %0d bytes",
        keys_per_phase,
        total_bytes,
        cleared_packets,
        rec.data0,
        cleared_bytes,
        rec.data1
        ));
  end
  foreach (rules[idx]) read_exact(rules[idx].rule_id, 1'b0, "after the hot rule");
endtask

// =============================================================================
// reserved_action
// =============================================================================
task automatic test_reserved_action();
  inv_action_t reserved;
  inv_action_t good;
  inv_cmd_rec rec;
  inv_key_t exact_key;
  inv_key_t tcam_key;
  inv_key_t new_key;
  inv_key_t new_tcam_key;
  int unsigned exact_rule;
  int unsigned tcam_rule;
  int unsigned tcam_slot;
  int unsigned idle_rule;
  start_up();
  watch_reserve(3);
  setup_profiles();
  reserved = random_action();
  reserved.kind = inv_act_kind_e'(2'd3);
  good = random_action();

  // installed rules that the refused commands must leave alone
  exact_key = random_key();
  exact_key.ip_proto = 8'd77;
  exact_rule = alloc_rule();
  exact_cmd(CMD_EXACT_INSERT, 0, exact_key, exact_rule, 300, good, 0, rec);
  tcam_key = random_key();
  tcam_key.ip_proto = 8'd78;
  tcam_rule = alloc_rule();
  tcam_slot = 5;
  tcam_cmd(CMD_TCAM_WRITE, tcam_slot, tcam_key, full_mask(), tcam_rule, 310, good, 0, 1'b0, 0, rec);
  u_host.wait_all(20000);
  for (int idx = 0; idx < 7; idx++) offer_key(exact_key, 100 + idx);
  for (int idx = 0; idx < 5; idx++) offer_key(tcam_key, 200 + idx);
  settle();
  read_exact(exact_rule, 1'b0, "before the refused commands");
  read_exact(tcam_rule, 1'b0, "before the refused commands");

  // EXACT_INSERT of a new key, reusing an installed rule ID: nothing of
  // that rule may change, its counters included
  new_key = random_key();
  new_key.ip_proto = 8'd79;
  exact_cmd(CMD_EXACT_INSERT, 0, new_key, exact_rule, 400, reserved, 1, rec);
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_BAD_ARG, $sformatf("EXACT_INSERT of kind 3: %s", rec.status.name()));
  // the same key inserted properly afterwards finds no entry
  idle_rule = alloc_rule();
  exact_cmd(CMD_EXACT_INSERT, 1, new_key, idle_rule, 50, reserved, 1, rec);
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_BAD_ARG, $sformatf("EXACT_INSERT of kind 3: %s", rec.status.name()));

  // TCAM_WRITE to a free slot, and one retiring the installed slot
  new_tcam_key = random_key();
  new_tcam_key.ip_proto = 8'd80;
  tcam_cmd(CMD_TCAM_WRITE, tcam_slot + 1, new_tcam_key, full_mask(), alloc_rule(), 500, reserved,
           1, 1'b0, 0, rec);
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_BAD_ARG, $sformatf("TCAM_WRITE of kind 3: %s", rec.status.name()));
  tcam_cmd(CMD_TCAM_WRITE, tcam_slot + 2, new_tcam_key, full_mask(), alloc_rule(), 500, reserved,
           1, 1'b1, tcam_slot, rec);
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_BAD_ARG, $sformatf(
        "TCAM_WRITE of kind 3 with retire: %s", rec.status.name()));

  // modifies keep the old priority and action
  exact_cmd(CMD_EXACT_MODIFY, 0, exact_key, 0, 999, reserved, 1, rec);
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_BAD_ARG, $sformatf("EXACT_MODIFY of kind 3: %s", rec.status.name()));
  tcam_cmd(CMD_TCAM_MODIFY, tcam_slot, '0, '0, 0, 999, reserved, 1, 1'b0, 0, rec);
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_BAD_ARG, $sformatf("TCAM_MODIFY of kind 3: %s", rec.status.name()));

  // refusals without an action, whose completions must carry zero data
  begin
    inv_cmd_t cmd;
    cmd = blank_cmd(CMD_STATS_READ);
    cmd.rule_id = RULE_ID_W'(RULE_IDS);
    cmd.clear = 1'b1;
    u_host.run_expect(cmd, ST_BAD_ARG, rec);
    u_host.run_expect(blank_cmd(inv_opcode_e'(4'hF)), ST_BAD_ARG, rec);
  end

  // every key against the model: the new keys miss, the old rules hit as
  // before, and the counters were not cleared
  for (int idx = 0; idx < 20; idx++) begin
    offer_key(exact_key, 64 + idx);
    offer_key(tcam_key, 65 + idx);
    offer_key(new_key, 66 + idx);
    offer_key(new_tcam_key, 67 + idx);
  end
  drain();
  foreach (u_keys.results[idx]) begin
    inv_key_item seen;
    seen = u_keys.results[idx];
    case (idx % 4)
      0: check(seen.hit && seen.rule_id == exact_rule && seen.prio == 300 && seen.action == good,
               $sformatf("exact rule after refused modify: hit %0d rule %0d prio %0d",
                         seen.hit, seen.rule_id, seen.prio));
      1: check(seen.hit && seen.rule_id == tcam_rule && seen.prio == 310 && seen.action == good,
               $sformatf("ternary rule after refused modify and retire: hit %0d rule %0d prio %0d",
                         seen.hit, seen.rule_id, seen.prio));
      default: check(!seen.hit, $sformatf("key of a refused write hit rule %0d", seen.rule_id));
    endcase
  end
  settle();
  read_exact(exact_rule, 1'b0, "after the refused commands");
  read_exact(tcam_rule, 1'b0, "after the refused commands");

  // the refused slots are still free and the refused key still absent
  tcam_cmd(CMD_TCAM_WRITE, tcam_slot + 1, new_tcam_key, full_mask(), alloc_rule(), 500, good, 0,
           1'b0, 0, rec);
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_OK, $sformatf("TCAM_WRITE after a refused one: %s", rec.status.name()));
  exact_cmd(CMD_EXACT_INSERT, 0, new_key, alloc_rule(), 400, good, 0, rec);
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_OK, $sformatf("EXACT_INSERT after a refused one: %s", rec.status.name()));

  // no idle timer was armed by a refused insert
  begin
    inv_evt_t events[$];
    age_one_pass(0, RULE_IDS - 1, events);
    check(events.size() == 0, $sformatf(
          "%0d expiry events after refused inserts, first rule %0d",
          events.size(),
          (events.size() > 0) ? events[0].rule_id : 0
          ));
  end
  for (int idx = 0; idx < 4; idx++) offer_key(new_key, 90);
  settle();
endtask

// =============================================================================
// evt_overflow
// =============================================================================
task automatic test_evt_overflow();
  localparam int unsigned QUEUE_DEPTH = 16;
  int unsigned count;
  int unsigned tick;
  longint pass_bound;
  longint start;
  longint popped;
  logic [31:0] value;
  logic [31:0] drops;
  logic [31:0] later_drops;
  int unsigned idle_ids[$];
  int unsigned reported[int unsigned];
  inv_evt_t events[$];
  longint seen[$];
  inv_cmd_rec rec;
  if (!$value$plusargs("idle=%d", count)) count = QUEUE_DEPTH + 8;
  start_up();
  watch_reserve(3);
  setup_profiles();
  // passes back to back, each within the pass bound
  tick = 1;
  pass_bound = PASS_BOUND;
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_ERROR);
  reg_check(REG_ERROR, 32'h0, "ERROR after reset");
  check(irq == 1'b0, "irq_o high with no cause");

  // idle rules spread over the rule ID range, exact and ternary
  for (int idx = 0; idx < int'(count); idx++) begin
    int unsigned rule_id;
    rule_id = 1 + idx * ((RULE_IDS - 2) / count);
    idle_ids.push_back(rule_id);
    if (idx % 3 == 2) begin
      tcam_cmd(CMD_TCAM_WRITE, idx % TCAM_ENTRIES, random_key(), full_mask(), rule_id, 1,
               random_action(), 1 + idx % 2, 1'b0, 0, rec);
    end else begin
      inv_key_t value_key;
      // random in every field, so keys stay distinct under every profile
      value_key = stim.wide_key();
      exact_cmd(CMD_EXACT_INSERT, idx % NUM_BANKS, value_key, rule_id, 1, random_action(),
                1 + idx % 2, rec);
    end
    if (u_host.outstanding.size() > 5) u_host.wait_all(20000);
  end
  u_host.wait_all(20000);
  foreach (u_host.history[idx]) begin
    check(u_host.history[idx].status == ST_OK, $sformatf(
          "idle rule %0d: %s", idx, u_host.history[idx].status.name()));
  end

  // the queue fills and the rest are refused
  u_host.reg_write(REG_AGE_TICK, tick);
  start = cycle;
  do begin
    repeat (500) @(posedge clk);
    u_host.reg_read(REG_STATUS, value);
    u_host.reg_read(REG_EVT_DROPS, drops);
  end while ((value[STATUS_EVT_LEVEL+:5] < QUEUE_DEPTH || drops < count - QUEUE_DEPTH) &&
             cycle - start < 4 * (tick + pass_bound));
  note($sformatf("event queue at %0d, %0d refused, %0d cycles after aging started",
                 value[STATUS_EVT_LEVEL+:5], drops, cycle - start));
  check(value[STATUS_EVT_LEVEL+:5] == QUEUE_DEPTH, $sformatf(
        "event queue level %0d, %0d expected", value[STATUS_EVT_LEVEL+:5], QUEUE_DEPTH));
  check(drops >= count - QUEUE_DEPTH, $sformatf(
        "EVT_DROPS %0d, at least %0d expected", drops, count - QUEUE_DEPTH));
  reg_check(REG_ERROR, 32'h1 << ERR_EVT_OVERFLOW, "ERROR with a refused event");
  u_host.reg_read(REG_IRQ_STATUS, value);
  check(value[IRQ_ERROR] && value[IRQ_EVT] && !value[IRQ_CPL], $sformatf(
        "IRQ_STATUS %h with a refused event and a full event queue", value));
  check(irq == 1'b1, "irq_o low with ERROR set and its cause enabled");

  // refused again at every pass while the queue stays full
  start = cycle;
  do begin
    repeat (500) @(posedge clk);
    u_host.reg_read(REG_EVT_DROPS, later_drops);
  end while (later_drops - drops < count - QUEUE_DEPTH && cycle - start < 2 * (tick + pass_bound));
  check(later_drops - drops >= count - QUEUE_DEPTH, $sformatf(
        "EVT_DROPS went from %0d to %0d over two passes with a full queue",
        drops, later_drops));

  // a clear drops the cause within two cycles, and the next refusal sets it
  u_host.reg_write(REG_ERROR, 32'h1 << ERR_EVT_OVERFLOW);
  repeat (2) @(posedge clk);
  #0;
  check(irq == 1'b0, "irq_o high two cycles after ERROR was cleared");
  start = cycle;
  while (irq == 1'b0 && cycle - start < 2 * (tick + pass_bound)) @(posedge clk);
  check(irq == 1'b1, "irq_o not raised again by a refusal after the clear");
  reg_check(REG_ERROR, 32'h1 << ERR_EVT_OVERFLOW, "ERROR after a refusal that followed a clear");

  // popping makes room, and each refused expiry comes at a later pass
  read_events(events, seen);
  popped = cycle;
  check(events.size() == QUEUE_DEPTH, $sformatf("%0d events popped from a full queue",
                                                events.size()));
  while (events.size() < count && cycle - popped < 2 * (tick + pass_bound)) begin
    repeat (200) @(posedge clk);
    read_events(events, seen);
  end
  foreach (events[idx]) begin
    bit known;
    known = 1'b0;
    foreach (idle_ids[other]) if (idle_ids[other] == events[idx].rule_id) known = 1'b1;
    check(events[idx].kind == EVT_EXPIRY && events[idx].info == 0 && known &&
              !reported.exists(events[idx].rule_id),
          $sformatf("event %0d: kind %0d rule %0d info %h", idx, events[idx].kind,
                    events[idx].rule_id, events[idx].info));
    reported[events[idx].rule_id] = 1;
  end
  check(events.size() == count, $sformatf(
        "%0d of %0d idle rules reported within %0d cycles of the pops",
        events.size(), count, cycle - popped));
  if (events.size() == count) begin
    note($sformatf("the refused expiries came %0d cycles after the queue was emptied",
                   seen[count-1] - popped));
  end

  // nothing more to offer, so the drops stop and the error can be cleared
  u_host.reg_read(REG_EVT_DROPS, drops);
  events.delete();
  age_one_pass(TCAM_ENTRIES - 1, RULE_IDS - 1, events);
  u_host.reg_read(REG_EVT_DROPS, later_drops);
  check(later_drops == drops, $sformatf(
        "EVT_DROPS went from %0d to %0d with every rule reported", drops, later_drops));
  check(events.size() == 0, $sformatf("%0d events after every rule was reported",
                                      events.size()));
  u_host.reg_write(REG_ERROR, 32'h1 << ERR_EVT_OVERFLOW);
  repeat (2) @(posedge clk);
  #0;
  check(irq == 1'b0, "irq_o high after the last refusal was cleared");
  reg_check(REG_ERROR, 32'h0, "ERROR after the clear");
  u_host.reg_read(REG_IRQ_STATUS, value);
  check(value[2:0] == 3'b000, $sformatf("IRQ_STATUS %h with empty queues and no error", value));
endtask

// =============================================================================
// accept_rate
// =============================================================================
// With RESERVE 3 and a key offered in every cycle, two keys are accepted in
// every three cycles while the counters are read and aging runs. AGE_TICK
// = 1 keeps a pass running all the time, and keys go on until an idle rule
// has been reported and at least +keys= have been sent.
task automatic test_accept_rate();
  int unsigned count;
  int unsigned sent;
  int unsigned tick;
  int unsigned idle_rule;
  rule_t hot;
  inv_cmd_rec rec;
  bit keys_done;
  bit stop;
  longint cleared_packets;
  longint cleared_bytes;
  longint total_bytes;
  longint read_worst;
  longint read_total;
  int unsigned read_count;
  int unsigned gaps;
  longint first_gap;
  inv_evt_t events[$];
  longint seen[$];
  longint inserted_idle;
  if (!$value$plusargs("keys=%d", count)) count = 30000;
  tick = 1;
  start_up();
  watch_reserve(3);
  setup_profiles();
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_CPL);

  hot.key = random_key();
  hot.rule_id = alloc_rule();
  exact_cmd(CMD_EXACT_INSERT, 0, hot.key, hot.rule_id, 1000, random_action(), 0, rec);
  u_host.wait_done(rec, 5000);
  check(rec.status == ST_OK, $sformatf("hot rule insert: %s", rec.status.name()));
  // an idle rule, so the aging scan has something to report
  idle_rule = RULE_IDS - 1;
  tcam_cmd(CMD_TCAM_WRITE, 0, ~hot.key, full_mask(), idle_rule, 1, random_action(), 1, 1'b0, 0,
           rec);
  u_host.wait_done(rec, 5000);
  check(rec.status == ST_OK, $sformatf("idle rule write: %s", rec.status.name()));
  u_host.reg_write(REG_AGE_TICK, tick);
  inserted_idle = cycle;

  u_keys.offer_always();
  total_bytes = 0;
  sent = 0;
  cleared_packets = 0;
  cleared_bytes = 0;
  read_worst = 0;
  read_total = 0;
  read_count = 0;
  keys_done = 1'b0;
  stop = 1'b0;
  fork
    begin
      while (!stop) begin
        if (u_keys.pending.size() < 200) begin
          for (int idx = 0; idx < 200; idx++) begin
            int unsigned length;
            length = rng.below(1 << LEN_W);
            total_bytes += length;
            offer_key(hot.key, length);
            sent++;
          end
        end
        @(posedge clk);
        stop = (sent >= count && events.size() != 0) ||
            cycle - inserted_idle > tick + 2 * PASS_BOUND + 2000;
      end
      while (!u_keys.idle()) @(posedge clk);
      keys_done = 1'b1;
    end
    begin
      while (!keys_done) begin
        longint latency;
        timed_stats_read(hot.rule_id, rng.chance(50), rec, latency);
        if (rec.cmd.clear) begin
          cleared_packets += rec.data0;
          cleared_bytes += rec.data1;
        end
        if (!keys_done) begin
          read_total += latency;
          read_count++;
          if (latency > read_worst) read_worst = latency;
        end
        repeat (rng.below(400)) @(posedge clk);
      end
    end
    begin
      while (!keys_done) begin
        read_events(events, seen);
        repeat (EVENT_POLL) @(posedge clk);
      end
    end
  join
  count = sent;

  // every key accepted, two in every three cycles
  gaps = 0;
  first_gap = -1;
  check(u_keys.accepted.size() == count, $sformatf("%0d of %0d keys accepted",
                                                   u_keys.accepted.size(), count));
  for (int idx = 0; idx + 2 < u_keys.accepted.size(); idx++) begin
    if (u_keys.accepted[idx+2].accept_cycle - u_keys.accepted[idx].accept_cycle != 3) begin
      if (first_gap < 0) first_gap = u_keys.accepted[idx].accept_cycle;
      gaps++;
    end
  end
  checks++;
  if (gaps != 0) begin
    fail($sformatf("%0d key pairs more than three cycles apart, the first at cycle %0d",
                   gaps, first_gap));
  end
  if (u_keys.accepted.size() > 0) begin
    longint window;
    window = u_keys.accepted[u_keys.accepted.size()-1].accept_cycle -
        u_keys.accepted[0].accept_cycle + 1;
    note($sformatf("%0d keys accepted in %0d cycles", u_keys.accepted.size(), window));
  end
  note($sformatf("STATS_READ under keys: %0d reads, mean %0d cycles, worst %0d cycles",
                 read_count, (read_count == 0) ? 0 : read_total / read_count, read_worst));

  settle();
  stats_read(hot.rule_id, 1'b0, rec);
  check(cleared_packets + rec.data0 == count && cleared_bytes + rec.data1 == total_bytes,
        $sformatf("hot rule hit %0d times for %0d bytes: %0d cleared + %0d left, %0d + %0d bytes",
                  count, total_bytes, cleared_packets, rec.data0, cleared_bytes, rec.data1));
  read_events(events, seen);
  check(events.size() == 1 && events[0].rule_id == idle_rule &&
            seen[0] - inserted_idle <= tick + 2 * PASS_BOUND + EVENT_POLL + 50, $sformatf(
        "%0d events under keys, first rule %0d after %0d cycles, the idle rule %0d expected once within %0d",
        events.size(), (events.size() > 0) ? events[0].rule_id : 0,
        (events.size() > 0) ? seen[0] - inserted_idle : 0, idle_rule, tick + 2 * PASS_BOUND));
  if (events.size() != 0) begin
    note($sformatf("idle rule reported %0d cycles after aging started under keys",
                   seen[0] - inserted_idle));
  end
endtask

// =============================================================================
// insert_load
// =============================================================================
// Every bank is filled to 85% without keys, then keys run at two in three
// cycles while one insert every 500 cycles lands in the filled banks. Half
// of the keys are installed keys that share a bucket with the latest
// insert, so they are the ones its kicks may move.
task automatic test_insert_load();
  localparam int unsigned FILL_PERCENT = 85;
  localparam int unsigned PERIOD = INSERT_BOUND;
  int unsigned inserts;
  int unsigned target;
  int unsigned row_bits;
  int unsigned backlog_worst;
  longint fill_start;
  longint latency_total;
  longint latency_worst;
  int unsigned latency_count;
  inv_key_t installed[$];
  inv_key_t in_bucket_a[int][$];
  inv_key_t in_bucket_b[int][$];
  inv_key_t neighbours[$];
  inv_cmd_rec stream[$];
  bit inserts_done;
  int unsigned fill_banks;
  if (!$value$plusargs("inserts=%d", inserts)) inserts = 200;
  // +banks= fills and inserts into only the first banks, to shorten the
  // largest point
  if (!$value$plusargs("banks=%d", fill_banks) || fill_banks > NUM_BANKS) fill_banks = NUM_BANKS;
  row_bits = $clog2(BANK_ENTRIES / 8);
  start_up();
  watch_reserve(3);
  for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
    set_profile(bank, '1, 128, 128, 32'h5EED_0000 + bank);
  end
  u_host.poll_gap = 1;
  u_host.max_outstanding = 8;

  // fill, as many commands in flight as the command FIFO takes
  fill_start = cycle;
  target = BANK_ENTRIES * FILL_PERCENT / 100;
  for (int bank = 0; bank < int'(fill_banks); bank++) begin
    for (int idx = 0; idx < int'(target); idx++) begin
      inv_key_t value;
      inv_cmd_rec rec;
      logic [31:0] hash;
      value = '0;
      value[127:64] = {rng.next(), rng.next()};
      exact_cmd(CMD_EXACT_INSERT, bank, value, bank * BANK_ENTRIES + idx + 1, 100 + bank,
                forward_action(bank), 0, rec);
      installed.push_back(value);
      hash = crc32c_key(32'h5EED_0000 + bank, value);
      in_bucket_a[(bank<<16)|int'(bucket_a(hash, row_bits))].push_back(value);
      in_bucket_b[(bank<<16)|int'(bucket_b(hash, row_bits))].push_back(value);
    end
  end
  u_host.wait_all(100000);
  foreach (u_host.history[idx]) begin
    if (u_host.history[idx].cmd.opcode == CMD_EXACT_INSERT && u_host.history[idx].status != ST_OK)
    begin
      fail($sformatf("fill insert %0d: %s", idx, u_host.history[idx].status.name()));
    end
  end
  for (int bank = 0; bank < int'(fill_banks); bank++) begin
    check(model.live_entries(bank) >= target, $sformatf(
          "bank %0d holds %0d entries after the fill, %0d wanted", bank,
          model.live_entries(bank), target));
  end
  note($sformatf("filled %0d banks to %0d entries each (%0d%%) in %0d cycles", fill_banks, target,
                 FILL_PERCENT, cycle - fill_start));

  // inserts every PERIOD cycles whatever the backlog, so a refused
  // doorbell is seen
  u_host.max_outstanding = 1000;
  u_keys.offer_always();
  backlog_worst = 0;
  inserts_done = 1'b0;
  neighbours.delete();
  fork
    begin
      while (!inserts_done) begin
        if (u_keys.pending.size() < 100) begin
          for (int idx = 0; idx < 100; idx++) begin
            inv_key_t value;
            if (neighbours.size() != 0 && rng.chance(50)) value = neighbours[rng.below(neighbours.size())];
            else if (rng.chance(10)) value = fill_key();
            else value = installed[rng.below(installed.size())];
            offer_key(value, 64 + rng.below(1400));
          end
        end
        @(posedge clk);
      end
    end
    begin
      longint next_at;
      next_at = cycle + PERIOD;
      for (int idx = 0; idx < int'(inserts); idx++) begin
        inv_key_t value;
        inv_cmd_rec rec;
        logic [31:0] hash;
        int unsigned bank;
        while (cycle < next_at) @(posedge clk);
        next_at += PERIOD;
        if (u_host.outstanding.size() + u_host.command_queue.size() > backlog_worst) begin
          backlog_worst = u_host.outstanding.size() + u_host.command_queue.size();
        end
        bank = idx % fill_banks;
        value = '0;
        value[127:64] = {rng.next(), rng.next()};
        hash = crc32c_key(32'h5EED_0000 + bank, value);
        neighbours = in_bucket_a[(bank<<16)|int'(bucket_a(hash, row_bits))];
        foreach (in_bucket_b[(bank<<16)|int'(bucket_b(hash, row_bits))][item]) begin
          neighbours.push_back(in_bucket_b[(bank<<16)|int'(bucket_b(hash, row_bits))][item]);
        end
        neighbours.push_back(value);
        exact_cmd(CMD_EXACT_INSERT, bank, value, bank * BANK_ENTRIES + target + 1 + idx / fill_banks,
                  100 + bank, forward_action(bank), 0, rec);
        stream.push_back(rec);
        installed.push_back(value);
        in_bucket_a[(bank<<16)|int'(bucket_a(hash, row_bits))].push_back(value);
        in_bucket_b[(bank<<16)|int'(bucket_b(hash, row_bits))].push_back(value);
      end
      while (cycle < next_at) @(posedge clk);
      inserts_done = 1'b1;
    end
  join
  settle();
  u_host.max_outstanding = 6;

  latency_total = 0;
  latency_worst = 0;
  latency_count = 0;
  foreach (stream[idx]) begin
    check(stream[idx].done && stream[idx].status == ST_OK && stream[idx].doorbell_resp == 2'b00,
          $sformatf("insert %0d under keys: %s, doorbell response %0d", idx,
                    stream[idx].status.name(), stream[idx].doorbell_resp));
    if (stream[idx].done) begin
      check(stream[idx].done_cycle - stream[idx].response_cycle <= INSERT_BOUND + POLL_SLACK,
            $sformatf("insert %0d: completion read %0d cycles after its doorbell response, bound %0d",
                      idx, stream[idx].done_cycle - stream[idx].response_cycle, INSERT_BOUND));
      latency_total += stream[idx].latency();
      latency_count++;
      if (stream[idx].latency() > latency_worst) latency_worst = stream[idx].latency();
    end
  end
  check(latency_count == inserts, $sformatf("%0d of %0d inserts completed", latency_count,
                                            inserts));
  // The count is taken before staging and excludes the new command. It
  // stands in for commands queued or executing, and is high by the polling
  // delay.
  check(backlog_worst + 1 <= INSERT_BACKLOG, $sformatf(
        "a doorbell found %0d commands outstanding, %0d with it, bound %0d", backlog_worst,
        backlog_worst + 1, INSERT_BACKLOG));
  reg_check(REG_DB_REFUSED, 32'h0, "DB_REFUSED after the insert stream");
  note($sformatf({"insert at %0d%% fill under two keys in three cycles: %0d inserts, ",
                  "mean %0d cycles, worst %0d cycles (doorbell to completion read), ",
                  "backlog worst %0d"},
                 FILL_PERCENT, latency_count,
                 (latency_count == 0) ? 0 : latency_total / latency_count, latency_worst,
                 backlog_worst));
endtask

// =============================================================================
// credit_window
// =============================================================================
// most cycles without an accepted key in any window of a given length
// between the first and the last acceptance, with a key offered throughout
function automatic longint worst_low(const ref longint accepts[$], input int unsigned window);
  /* verilator no_inline_task */
  longint first;
  longint span;
  int unsigned prefix[$];
  int unsigned total;
  longint worst;
  int idx;
  if (accepts.size() < 2) return 0;
  first = accepts[0];
  span = accepts[accepts.size()-1] - first + 1;
  if (span < window) return 0;
  idx = 0;
  total = 0;
  prefix.push_back(0);
  for (longint at = 0; at < span; at++) begin
    if (idx < accepts.size() && accepts[idx] == first + at) begin
      total++;
      idx++;
    end
    prefix.push_back(total);
  end
  worst = 0;
  for (longint at = 0; at + window <= span; at++) begin
    longint low;
    low = window - (prefix[at+window] - prefix[at]);
    if (low > worst) worst = low;
  end
  return worst;
endfunction

// With RESERVE 0 or above 3 and a key offered in every cycle, the counter
// credit holds ready low for at most W / 4 + 40 cycles in any W cycles.
task automatic test_credit_window();
  int unsigned count;
  int unsigned reserve_list[2];
  rule_t hot;
  inv_cmd_rec rec;
  int unsigned windows[5];
  longint total_packets;
  longint total_bytes;
  longint cleared_packets;
  longint cleared_bytes;
  longint read_worst;
  bit keys_done;
  if (!$value$plusargs("keys=%d", count)) count = 30000;
  start_up();
  setup_profiles();
  u_host.reg_write(REG_AGE_TICK, AGE_TICK_MIN);
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_CPL);
  cleared_packets = 0;
  cleared_bytes = 0;
  hot.key = random_key();
  hot.rule_id = alloc_rule();
  exact_cmd(CMD_EXACT_INSERT, 0, hot.key, hot.rule_id, 1000, random_action(), 0, rec);
  u_host.wait_done(rec, 5000);
  check(rec.status == ST_OK, $sformatf("hot rule insert: %s", rec.status.name()));
  reserve_list = '{0, 6};
  windows = '{16, 64, 256, 1024, 4096};
  total_packets = 0;
  total_bytes = 0;
  foreach (reserve_list[run]) begin
    longint accepts[$];
    int unsigned reserve;
    reserve = reserve_list[run];
    watch_reserve(reserve);
    for (int idx = 0; idx < int'(count); idx++) begin
      int unsigned length;
      length = rng.below(1 << LEN_W);
      total_bytes += length;
      offer_key(hot.key, length);
    end
    total_packets += count;
    u_keys.offer_always();
    // STATS_READ keeps its bound at any key rate, as it needs no keyless
    // cycle
    keys_done = 1'b0;
    read_worst = 0;
    fork
      begin
        while (!u_keys.idle()) @(posedge clk);
        keys_done = 1'b1;
      end
      begin
        while (!keys_done) begin
          longint latency;
          timed_stats_read(hot.rule_id, 1'b1, rec, latency);
          cleared_packets += rec.data0;
          cleared_bytes += rec.data1;
          if (latency > read_worst) read_worst = latency;
          repeat (rng.below(300)) @(posedge clk);
        end
      end
    join
    note($sformatf("RESERVE %0d: STATS_READ with a key offered every cycle, worst %0d cycles",
                   reserve, read_worst));
    foreach (u_keys.accepted[idx]) accepts.push_back(u_keys.accepted[idx].accept_cycle);
    check(accepts.size() == count, $sformatf("%0d of %0d keys accepted", accepts.size(), count));
    foreach (windows[item]) begin
      longint low;
      longint allowed;
      low = worst_low(accepts, windows[item]);
      // reserved cycles come on top of the credit
      allowed = windows[item] / 4 + 40;
      if (reserve != 0) allowed += (windows[item] + reserve - 1) / reserve;
      check(low <= allowed, $sformatf(
            "RESERVE %0d: key_ready low in %0d of %0d cycles with a key offered, %0d allowed",
            reserve, low, windows[item], allowed));
      note($sformatf("RESERVE %0d: key_ready low in at most %0d of any %0d cycles", reserve, low,
                     windows[item]));
    end
    if (accepts.size() > 1) begin
      note($sformatf("RESERVE %0d: %0d keys accepted in %0d cycles", reserve, accepts.size(),
                     accepts[accepts.size()-1] - accepts[0] + 1));
    end
    settle();
  end
  watch_reserve(3);
  stats_read(hot.rule_id, 1'b0, rec);
  check(rec.status == ST_OK && cleared_packets + rec.data0 == total_packets &&
            cleared_bytes + rec.data1 == total_bytes, $sformatf(
        "hot rule read %0d + %0d packets %0d + %0d bytes, %0d and %0d sent", cleared_packets,
        rec.data0, cleared_bytes, rec.data1, total_packets, total_bytes));
endtask

// =============================================================================
// full_insert
// =============================================================================
// Bank 0 is filled until an insert completes FULL. A FULL insert leaves the
// table as it was, so a new key with the same hash lands on the same two
// buckets and completes FULL as well. Such keys are inserted one every
// INSERT_BOUND cycles while keys take two of every three cycles.
localparam int unsigned FULL_BANK = 0;
localparam logic [31:0] FULL_SEED = 32'h5EED_0000;

function automatic inv_key_t fill_key();
  inv_key_t value;
  value = '0;
  value[127:64] = {rng.next(), rng.next()};
  return value;
endfunction

// the key with its L4 ports solved so that it hashes to target; the
// profile of the bank keeps every field
function automatic inv_key_t key_with_hash(inv_key_t base, logic [31:0] target);
  /* verilator no_inline_task */
  inv_key_t key;
  logic [31:0] origin;
  logic [31:0] columns[32];
  key = base;
  {key.l4_src, key.l4_dst} = '0;
  origin = crc32c_key(FULL_SEED, key);
  for (int col = 0; col < 32; col++) begin
    inv_key_t probe;
    probe = key;
    {probe.l4_src, probe.l4_dst} = 32'd1 << col;
    columns[col] = crc32c_key(FULL_SEED, probe) ^ origin;
  end
  {key.l4_src, key.l4_dst} = inv_gf2_pkg::solve_gf2(columns, target ^ origin);
  return key;
endfunction

task automatic full_bank_insert(input inv_key_t value, output rule_t rule);
  inv_cmd_rec rec;
  rule.key     = value;
  rule.unit    = FULL_BANK;
  rule.slot    = 0;
  rule.rule_id = alloc_rule();
  exact_cmd(CMD_EXACT_INSERT, FULL_BANK, value, rule.rule_id, 100, forward_action(rule.rule_id % 16),
            0, rec);
  rule.rec = rec;
endtask

task automatic test_full_insert();
  int unsigned inserts;
  rule_t fill[$];
  inv_key_t refused[$];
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
  watch_reserve(3);
  for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
    set_profile(bank, '1, 128, 128, FULL_SEED + bank);
  end
  u_host.poll_gap = 1;

  // fill, without keys, until the first FULL
  u_host.max_outstanding = 8;
  found = 1'b0;
  scanned = 0;
  while (!found && fill.size() < BANK_ENTRIES + 64) begin
    rule_t rule;
    full_bank_insert(fill_key(), rule);
    fill.push_back(rule);
    while (scanned < fill.size() && fill[scanned].rec.finished) begin
      if (fill[scanned].rec.done && fill[scanned].rec.status == ST_FULL) found = 1'b1;
      scanned++;
    end
  end
  u_host.wait_all(100000);
  for (int idx = fill.size() - 1; idx >= 0; idx--) begin
    if (fill[idx].rec.done && fill[idx].rec.status == ST_FULL) begin
      refused.push_back(fill[idx].key);
      fill.delete(idx);
    end
  end
  check(refused.size() != 0, $sformatf("bank %0d took %0d inserts without FULL", FULL_BANK,
                                       fill.size()));
  if (refused.size() == 0) return;

  // A probe with the hash of a refused key that completes FULL fixes the
  // buckets. One that completes OK changed the table, so another is sent.
  target = crc32c_key(FULL_SEED, refused[0]);
  found = 1'b0;
  for (int attempt = 0; attempt < 64 && !found; attempt++) begin
    rule_t rule;
    full_bank_insert(key_with_hash(fill_key(), target), rule);
    u_host.wait_done(rule.rec, 100000);
    check(crc32c_key(FULL_SEED, rule.key) == target, "probe key does not have the chosen hash");
    if (rule.rec.done && rule.rec.status == ST_FULL) begin
      refused.push_back(rule.key);
      probe = rule.rec;
      found = 1'b1;
    end else begin
      fill.push_back(rule);
    end
  end
  check(found, "no probe with a refused key's hash completed FULL");
  if (!found) return;
  installed = model.live_entries(FULL_BANK);
  note($sformatf("bank %0d full at %0d of %0d entries (%0d%%), %0d keys of the fill refused",
                 FULL_BANK, installed, BANK_ENTRIES, installed * 100 / BANK_ENTRIES,
                 refused.size()));

  // keys on two of every three cycles, one insert into the full bank every
  // INSERT_BOUND cycles, whatever the backlog
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1);
  u_host.max_outstanding = 1000;
  irq_rises.delete();
  u_keys.offer_always();
  stop = 1'b0;
  fork
    begin
      while (!stop) begin
        if (u_keys.pending.size() < 100) begin
          for (int idx = 0; idx < 100; idx++) begin
            inv_key_t value;
            int unsigned pick;
            pick = rng.below(10);
            if (pick < 6) value = fill[rng.below(fill.size())].key;
            else if (pick < 8) value = refused[rng.below(refused.size())];
            else value = fill_key();
            offer_key(value, 64 + rng.below(1400));
          end
        end
        @(posedge clk);
      end
    end
    begin
      longint next_at;
      longint limit;
      bit all_done;
      repeat (200) @(posedge clk);
      next_at = cycle;
      for (int idx = 0; idx < int'(inserts); idx++) begin
        rule_t rule;
        while (cycle < next_at) @(posedge clk);
        next_at += INSERT_BOUND;
        u_host.reg_read(REG_STATUS, status);
        check(!status[STATUS_CMD_FULL], $sformatf("insert %0d: STATUS.cmd_full before its doorbell",
                                                  idx));
        full_bank_insert(key_with_hash(fill_key(), target), rule);
        stream.push_back(rule.rec);
        refused.push_back(rule.key);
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
  note($sformatf({"FULL under two keys in three cycles: %0d inserts, mean %0d cycles, worst %0d cycles ",
                  "(doorbell response to posting), worst %0d cycles alone, backlog worst %0d"},
                 latency_count, (latency_count == 0) ? 0 : latency_total / latency_count,
                 latency_worst, service_worst, backlog_worst));

  // every key of the bank and every refused key once
  foreach (refused[idx]) begin
    check(model.lookup(refused[idx], model.version) == null, $sformatf(
          "refused key %0d matches a rule in the model", idx));
  end
  u_host.max_outstanding = 6;
  foreach (fill[idx]) begin
    offer_key(fill[idx].key, 64);
    if (idx % 64 == 63) while (u_keys.pending.size() > 32) @(posedge clk);
  end
  foreach (refused[idx]) offer_key(refused[idx], 65);
  settle();

  // counters of every rule of the bank, exact since the port is idle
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
  settle();
endtask

// =============================================================================
// reset_mid_traffic
// =============================================================================
// Reset with keys flowing, commands queued behind a full completion queue and
// expiry events pending. A key, a read and a write are offered in the first
// cycle after the release. The accesses wait for the reset synchronizer and
// the key for the sweep.
task automatic test_reset_mid_traffic();
  rule_t idle[$];
  inv_key_t lost[$];
  inv_cmd_rec rec;
  inv_cmd_t cmd;
  logic [31:0] value;
  logic [1:0] resp;
  int unsigned rung;
  int unsigned level;
  longint start;
  longint rise;
  longint ready_done;
  longint busy_offered;
  inv_key_item first_key;
  inv_bus_req first_read;
  inv_bus_req first_write;
  inv_bus_req status_read;
  inv_reg_map_t values;
  start_up();
  watch_reserve(2);
  setup_profiles();

  // idle rules on the lowest rule IDs and rules that keys hit
  for (int idx = 0; idx < 3; idx++) begin
    rule_t rule;
    add_rule(0, 1, rule);
    idle.push_back(rule);
  end
  install_rules(4 * NUM_BANKS + 4, 40);

  // registers away from their reset values, and aging until events wait
  u_host.reg_write(REG_IRQ_ENABLE, 32'h7);
  u_host.reg_write(REG_MISS_CFG, 32'h0055_00AA);
  u_host.reg_write(REG_TOKEN_CFG0, 32'h0003_0100);
  u_host.reg_write(REG_TOKEN_CFG1, 32'h0005_0200);
  u_host.reg_write(REG_AGE_TICK, 32'h1);
  start = cycle;
  do begin
    repeat (100) @(posedge clk);
    u_host.reg_read(REG_STATUS, value);
  end while (value[STATUS_EVT_LEVEL+:5] == 0 && cycle - start < 2 * PASS_BOUND + 1000);
  check(value[STATUS_EVT_LEVEL+:5] != 0, "no expiry event pending before the reset");

  // keys flowing, then doorbells until one is refused: NOPs fill the
  // completion queue and inserts wait behind them in the command FIFO
  u_host.wait_all(20000);
  u_host.poll_enable = 1'b0;
  offer_keys(1000, 30);
  rung = 0;
  do begin
    if (rung < 16) begin
      cmd = blank_cmd(CMD_NOP);
    end else begin
      cmd = blank_cmd(CMD_EXACT_INSERT);
      cmd.bank = BANK_W'(rng.below(NUM_BANKS));
      cmd.key = random_key();
      cmd.rule_id = RULE_ID_W'(alloc_rule());
      cmd.prio = 16'(1 + rng.below(1000));
      cmd.action = random_action();
      lost.push_back(cmd.key);
    end
    u_host.issue(cmd, rec, resp);
    if (resp == 2'b00) rung++;
  end while (resp == 2'b00 && rung < 40);
  check(resp == 2'b10, $sformatf("doorbell %0d answered %0d with the queues full", rung + 1, resp));
  u_host.reg_read(REG_STATUS, value);
  level = value[STATUS_EVT_LEVEL+:5];
  check(value[STATUS_CMD_FULL] && value[STATUS_CMD_BUSY] && value[STATUS_CPL_LEVEL+:5] == 16 &&
            level != 0, $sformatf("STATUS %h before the reset, %0d doorbells taken", value, rung));
  reg_check(REG_ERROR, 32'h1, "ERROR before the reset");
  reg_check(REG_DB_REFUSED, 32'h1, "DB_REFUSED before the reset");
  reg_check(REG_IRQ_STATUS, 32'h7, "IRQ_STATUS before the reset");
  check(irq == 1'b1, "irq_o low before the reset with every cause enabled and set");

  // reset with a key just accepted and more waiting
  reserve_watch = 1'b0;
  while (!(key_valid && u_keys.pending.size() > 1 && u_keys.accepted.size() != 0 &&
           cycle - u_keys.accepted[$].accept_cycle <= 2 && u_host.u_master.idle())) begin
    @(posedge clk);
  end
  rst_n <= 1'b0;
  @(posedge clk);
  u_keys.flush();
  repeat (4) @(posedge clk);
  scoreboard_reset();

  // key, read and write in the first cycle after the release
  first_key = new();
  first_key.key = lost[0];
  first_key.meta = next_meta;
  first_key.length = LEN_W'(64);
  next_meta++;
  release_request = 1'b1;
  wait (release_pending);
  rise = release_cycle;
  first_key.not_before = rise;
  u_keys.send(first_key);
  fork
    u_host.u_master.read_from(REG_RESERVE, rise, first_read);
    u_host.u_master.write_from(REG_IRQ_ENABLE, 32'h1 << IRQ_CPL, rise, first_write);
  join
  check(reset_rise_cycle == rise && first_offers == 4'b1111, $sformatf(
        "reset rose at %0d, planned %0d, with key_valid, arvalid, awvalid, wvalid %b",
        reset_rise_cycle, rise, first_offers));
  check(first_read.offered == rise && first_write.offered == rise, $sformatf(
        "read offered at %0d and write at %0d, reset rose at %0d", first_read.offered,
        first_write.offered, rise));
  check(first_read.accepted >= rise + 2 && first_write.accepted >= rise + 2, $sformatf(
        "read accepted at %0d and write at %0d, reset rose at %0d", first_read.accepted,
        first_write.accepted, rise));
  check(first_read.resp == 2'b00 && first_read.data == 32'h3, $sformatf(
        "RESERVE read offered in the first cycle after reset: response %0d data %h",
        first_read.resp, first_read.data));
  check(first_write.resp == 2'b00, $sformatf(
        "IRQ_ENABLE write offered in the first cycle after reset: response %0d", first_write.resp));

  // registers at their reset values, but the one just written; the key
  // counters are checked against the model at the next settle
  values = u_host.reset_values(0);
  values[REG_IRQ_ENABLE] = 32'h1 << IRQ_CPL;
  values[REG_CONFIG] = {
    15'h0, 1'b1, 4'(TCAM_SLICE_BITS), 4'($clog2(TCAM_ENTRIES)), 4'($clog2(BANK_ENTRIES)),
    4'(NUM_BANKS)
  };
  u_host.check_registers(values, "after reset in mid-traffic");

  // the key waits for the sweep, and is taken within a reservation period
  // of its end
  busy_offered = -1;
  ready_done = -1;
  start = cycle;
  do begin
    u_host.u_master.read_from(REG_STATUS, 0, status_read);
    if (status_read.data[STATUS_READY]) ready_done = status_read.done;
    else busy_offered = status_read.offered;
  end while (ready_done < 0 && cycle - start < 4 * RULE_IDS + 1000);
  while (first_key.accept_cycle < 0 && cycle - rise < 4 * RULE_IDS + 1000) @(posedge clk);
  check(ready_done >= 0 && ready_done - rise <= 2 + RULE_IDS + 64 + 64, $sformatf(
        "STATUS.ready read at %0d, reset rose at %0d", ready_done, rise));
  check(first_key.accept_cycle >= rise + 2 && first_key.accept_cycle > busy_offered &&
            first_key.accept_cycle <= rise + 2 + RULE_IDS + 64 + 3 &&
            first_key.accept_cycle <= ready_done + 3,
        $sformatf({"key offered at %0d accepted at %0d: reset rose at %0d, STATUS.ready read 0 ",
                   "from %0d and 1 by %0d"}, first_key.offer_cycle, first_key.accept_cycle, rise,
                  busy_offered, ready_done));
  note($sformatf("first key offered at %0d and accepted at %0d, reset rose at %0d",
                 first_key.offer_cycle, first_key.accept_cycle, rise));
  watch_reserve(3);
  u_host.poll_enable = 1'b1;

  // every rule is gone, the queued inserts included
  offer_keys(100, 0);
  foreach (idle[idx]) offer_key(idle[idx].key, 64);
  foreach (lost[idx]) offer_key(lost[idx], 64);
  settle();

  // profiles are all zero, so an exact rule masks to zero and takes every
  // key until it is deleted
  begin
    inv_cmd_rec deleted;
    exact_cmd(CMD_EXACT_INSERT, NUM_BANKS - 1, random_key(), alloc_rule(), 7, random_action(), 0,
              rec);
    u_host.wait_done(rec, 5000);
    check(rec.status == ST_OK, $sformatf("insert into a zero profile: %s", rec.status.name()));
    check(irq_rises.size() != 0 && irq_rises[$] > rise,
          "no rise of irq_o at a completion, with the cpl cause enabled in the first cycle");
    offer_keys(100, 100);
    offer_keys(50, 0);
    while (u_keys.pending.size() > 20) @(posedge clk);
    exact_cmd(CMD_EXACT_DELETE, NUM_BANKS - 1, random_key(), 0, 0, '0, 0, deleted);
    u_host.wait_done(deleted, 5000);
    check(deleted.status == ST_OK, $sformatf("delete from a zero profile: %s",
                                             deleted.status.name()));
    settle();
    check_stats(rec.cmd.rule_id);
  end

  // with the profiles set again the old keys still miss, and new rules work
  setup_profiles();
  offer_keys(100, 0);
  foreach (lost[idx]) offer_key(lost[idx], 64);
  settle();
  rules.delete();
  install_rules(4 * NUM_BANKS + 4, 40);
  offer_keys(500, 30);
  settle();
  check_rule_stats();
  u_host.check_idle_queues();
  note($sformatf("reset window: %0d cycles checked", quiet_checks));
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
  inv_cmd_rec rec;
  inv_cmd_t cmd;
  rule_t idle;
  logic [31:0] config_value;
  logic [31:0] value;
  logic [1:0] resp;
  int unsigned rung;
  int unsigned draws;
  int hot;
  longint start;
  config_value = {
    15'h0, 1'b1, 4'(TCAM_SLICE_BITS), 4'($clog2(TCAM_ENTRIES)), 4'($clog2(BANK_ENTRIES)),
    4'(NUM_BANKS)
  };
  start_up();
  u_host.poll_enable = 1'b0;

  // reset values
  expected = u_host.idle_values(1, config_value);
  u_host.sweep_reads(expected, 1, 1'b0, rng, "after reset");
  u_host.sweep_reads(expected, 1, 1'b1, rng, "after reset, odd accesses");

  // read-write and staging registers
  u_host.check_read_write(1, rng, expected);
  u_host.check_doorbell_staging(1, rng, expected);
  u_host.sweep_reads(expected, 1, 1'b1, rng, "after the read-write checks");

  // reset values again for the traffic below
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);
  u_host.reg_write(REG_AGE_TICK, 32'h0);
  u_host.reg_write(REG_RESERVE, 32'h3);
  u_host.reg_write(REG_MISS_CFG, 32'h0100_0100);
  u_host.reg_write(REG_TOKEN_CFG0, 32'h0008_0010);
  u_host.reg_write(REG_TOKEN_CFG1, 32'h0008_0010);
  u_host.staged.delete();
  u_host.poll_enable = 1'b1;

  // counters moved by keys, and one idle rule that reports its expiry
  setup_profiles();
  install_rules(2 * NUM_BANKS + 2, 40);
  offer_keys(300, 30);
  settle();

  // the idle rule's key is redrawn until its bank does not hold it, so
  // its insert completes OK on every seed
  idle.rule_id = alloc_rule();
  idle.slot = 0;
  draws = 0;
  do begin
    idle.key = random_key();
    idle.unit = rng.below(NUM_BANKS);
    draws++;
  end while (model.exact_find(idle.unit, model.masked_key(idle.unit, idle.key, model.version),
                              model.version) != null);
  note($sformatf("idle rule key drawn %0d times for bank %0d", draws, idle.unit));
  exact_cmd(CMD_EXACT_INSERT, idle.unit, idle.key, idle.rule_id, rng.below(1000), random_action(),
            1, idle.rec);
  u_host.wait_all(20000);
  check(idle.rec.status == ST_OK, $sformatf("idle rule insert: %s", idle.rec.status.name()));
  u_host.reg_write(REG_AGE_TICK, 32'h1);
  start = cycle;
  do begin
    repeat (100) @(posedge clk);
    u_host.reg_read(REG_STATUS, value);
  end while (value[STATUS_EVT_LEVEL+:5] == 0 && cycle - start < 3 * PASS_BOUND + 1000);
  check(value[STATUS_EVT_LEVEL+:5] == 1, $sformatf("STATUS %h waiting for one expiry event", value
        ));
  u_host.reg_write(REG_AGE_TICK, 32'h0);

  // a STATS_READ of a hit rule at the head of a full completion queue, the
  // command FIFO full behind it and one doorbell refused
  hot = -1;
  foreach (rules[idx]) begin
    if (hot < 0 && rules[idx].rec.status == ST_OK &&
        model.counter_of(rules[idx].rule_id).packets_low > 0) begin
      hot = idx;
    end
  end
  check(hot >= 0, "no rule was hit");
  if (hot < 0) hot = 0;
  u_host.poll_enable = 1'b0;
  cmd = blank_cmd(CMD_STATS_READ);
  cmd.rule_id = RULE_ID_W'(rules[hot].rule_id);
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
  u_host.read_mapped(1, held, "queues full");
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
  check(held[REG_EVT_HEAD] == 32'h11 && held[REG_EVT_RULE] == idle.rule_id &&
            held[REG_EVT_INFO] == 0, $sformatf(
        "EVT_HEAD %h EVT_RULE %h EVT_INFO %h for the expiry of rule %0d", held[REG_EVT_HEAD],
        held[REG_EVT_RULE], held[REG_EVT_INFO], idle.rule_id));
  check(held[REG_CNT_BASE] != 0 && held[REG_CNT_BASE+8] != 0, "key counters still zero");

  // reads, then writes to every read-only and unmapped offset
  u_host.sweep_reads(held, 1, 1'b1, rng, "queues full, odd accesses");
  u_host.check_read_only(1, rng, held);
  u_host.check_unmapped_writes(1, rng, held);
  u_host.sweep_reads(held, 1, 1'b0, rng, "queues full, after the writes");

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
  offer_keys(300, 30);
  settle();
  check_rule_stats();
  u_host.check_idle_queues();

  // the cpl cause holds until the last of two completions is popped
  u_host.poll_enable = 1'b0;
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_CPL);
  u_host.reg_write(REG_CMD_CTRL, {16'hC0DE, 12'h0, 4'(CMD_NOP)});
  u_host.reg_write(REG_DOORBELL, 32'h1);
  u_host.reg_write(REG_DOORBELL, 32'h1);
  repeat (200) @(posedge clk);
  u_host.reg_read(REG_STATUS, value);
  check(value[STATUS_CPL_LEVEL+:5] == 2, $sformatf("STATUS %h after two doorbells", value));
  u_host.reg_write(REG_CPL_POP, 32'h1);
  repeat (IRQ_DELAY + 1) @(posedge clk);
  reg_check(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS with one of two completions popped");
  check(irq == 1'b1, "irq_o low with one completion left and the cpl cause enabled");
  u_host.reg_write(REG_CPL_POP, 32'h1);
  repeat (IRQ_DELAY + 1) @(posedge clk);
  reg_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS with both completions popped");
  check(irq == 1'b0, "irq_o high with the completion queue empty");
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);

  // CMD_CTRL was written around the staging cache
  u_host.staged.delete();
  u_host.poll_enable = 1'b1;
endtask

// =============================================================================
// reset_doorbell
// =============================================================================
// Reset with keys flowing and commands queued, then a doorbell in the first
// cycle after the release. The staging registers hold their reset value
// then, so the command is a NOP with tag 0 and completes BAD_ARG once the
// sweep has ended. A second doorbell, rung during the sweep, completes after
// it. Commands queued before the reset leave no completion.
task automatic test_reset_doorbell();
  inv_cmd_rec rec;
  inv_cmd_t cmd;
  logic [31:0] value;
  logic [31:0] head;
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
  install_rules(2 * NUM_BANKS + 2, 40);

  // keys flowing and commands queued behind a full completion queue
  u_host.wait_all(20000);
  u_host.poll_enable = 1'b0;
  offer_keys(1000, 30);
  rung = 0;
  do begin
    if (rung < 16) begin
      cmd = blank_cmd(CMD_NOP);
    end else begin
      cmd = blank_cmd(CMD_EXACT_INSERT);
      cmd.bank = BANK_W'(rng.below(NUM_BANKS));
      cmd.key = random_key();
      cmd.rule_id = RULE_ID_W'(alloc_rule());
      cmd.prio = 16'(1 + rng.below(1000));
      cmd.action = random_action();
    end
    u_host.issue(cmd, rec, resp);
    if (resp == 2'b00) rung++;
  end while (resp == 2'b00 && rung < 40);
  check(resp == 2'b10, $sformatf("doorbell %0d answered %0d with the queues full", rung + 1, resp));

  // reset with a key just accepted and more waiting
  while (!(key_valid && u_keys.pending.size() > 1 && u_keys.accepted.size() != 0 &&
           cycle - u_keys.accepted[$].accept_cycle <= 2 && u_host.u_master.idle())) begin
    @(posedge clk);
  end
  rst_n <= 1'b0;
  @(posedge clk);
  u_keys.flush();
  repeat (4) @(posedge clk);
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
  setup_profiles();
  rules.delete();
  install_rules(2 * NUM_BANKS + 2, 40);
  offer_keys(300, 30);
  settle();
  check_rule_stats();
  u_host.check_idle_queues();
endtask
