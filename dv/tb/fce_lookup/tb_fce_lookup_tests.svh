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

task automatic check_bound(input inv_cmd_rec rec, input longint bound, input string what);
  check(rec.done && rec.latency() <= bound, $sformatf(
        "%s %s took %0d cycles, bound %0d", what, rec.cmd.opcode.name(), rec.latency(), bound));
endtask

// =============================================================================
// smoke
// =============================================================================
task automatic test_smoke();
  int unsigned aging;
  logic [31:0] value;
  logic [1:0] resp;
  start_up();
  reg_check(REG_ID, ID_VALUE, "ID");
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
  reg_check(REG_ID, ID_VALUE, "ID after a write");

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

  // an idle rule expires once, at its first visit, with no keys offered;
  // +aging=0 leaves this out at the largest point, where a pass is long
  if (!$value$plusargs("aging=%d", aging)) aging = 1;
  if (aging) begin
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
    while (events.size() == 0 && cycle - inserted < 6 * RULE_IDS + 1000) begin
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
    repeat (4 * RULE_IDS) @(posedge clk);
    read_events(events, seen);
    check(events.size() == 0, $sformatf("%0d more events for a reported rule", events.size()));
  end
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
  packet1.ip_src = 32'h8000_0000;
  packet1.ip_dst = 32'hD000_0000;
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
  packet2.ip_src = 32'hF000_0000;
  packet2.ip_dst = 32'h0000_0000;
  packet2.ip_proto = PROTO_TCP;
  packet2.ip_tos = 6'd3;
  packet2.l4_src = 16'd22;
  packet2.l4_dst = 16'd1080;

  // rule 5 has every field given, so it sits in bank 0 with every field
  // enabled and the 3-bit IP prefixes; rule 3 in bank 1 by port and a
  // 3-bit destination prefix; rules 1, 2 and 4 in the ternary table
  set_profile(0, '1, 3, 3, 32'h0000_0005);
  set_profile(1, fields('{FLD_IN_PORT, FLD_IP_DST}), 0, 3, 32'h0000_0003);

  // rule 1: port 1, 00:03:FF, *, 0x8100, VLAN 15, *, 1101, 000*, TCP, 5, 5, 68
  value = '0;
  value.in_port = 16'd1;
  value.eth_src = 48'h0003FF_000000;
  value.eth_type = 16'h8100;
  value.vlan_id = 12'd15;
  value.ip_src = 32'hD000_0000;
  value.ip_dst = 32'h0000_0000;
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
      4,
      3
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
  value.ip_dst = 32'hC000_0000;
  exact_cmd(CMD_EXACT_INSERT, 1, value, 3, 30, action[3], 0, rec);

  // rule 4: port 2, destination 10**
  value = '0;
  value.in_port = 16'd2;
  value.ip_dst = 32'h8000_0000;
  mask = field_mask(fields('{FLD_IN_PORT, FLD_IP_DST}), 0, 2);
  tcam_cmd(CMD_TCAM_WRITE, 4, value, mask, 4, 20, action[4], 0, 1'b0, 0, rec);

  // rule 5: port 5, 17:66:A4, 0A:99:B3, 0x8000, VLAN 6 prio 1, 111*, 000*,
  // TCP, 3, 22, 1080
  value = packet2;
  value.ip_src = 32'hE000_0000;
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
    probe[rng.below(KEY_W)] ^= 1'b1;
    offer_key(probe, 64);
  end
  settle();
  for (int rule = 1; rule <= 5; rule++) check_stats(rule);
endtask

// =============================================================================
// reserve_updates
// =============================================================================
task automatic test_reserve_updates();
  int unsigned tick;
  int unsigned aging;
  int unsigned duration;
  bit keys_done;
  inv_evt_t events[$];
  longint seen[$];
  longint inserted_idle;
  longint worst[inv_opcode_e];
  int unsigned idle_rule;
  inv_cmd_rec rec;
  localparam int unsigned EVENT_POLL = 100;
  start_up();
  watch_reserve(3);
  setup_profiles();
  if (!$value$plusargs("tick=%d", tick)) tick = 8 * RULE_IDS;
  // the aging part needs a few passes under load, too long for the
  // larger points, where +aging=0 leaves it out
  if (!$value$plusargs("aging=%d", aging)) aging = 1;
  u_host.reg_write(REG_AGE_TICK, aging ? tick : 0);
  install_rules(8 * NUM_BANKS + 8, 30);

  // a rule that is never hit expires while keys come every cycle
  idle_rule = RULE_IDS - 2;
  tcam_cmd(CMD_TCAM_WRITE, free_slot(), '1, '1, idle_rule, 1, random_action(), 1, 1'b0, 0, rec);
  u_host.wait_done(rec, 5000);
  check(rec.status == ST_OK, $sformatf("idle rule write: %s", rec.status.name()));
  inserted_idle = cycle;

  duration = aging ? 2 * tick + 8 * RULE_IDS + 2000 : 30000;
  u_keys.offer_always();
  offer_keys(duration, 20);
  keys_done = 1'b0;
  fork
    begin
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
        stats_read(rule.rule_id, rng.chance(50), rec);
        check_bound(rec, COMMAND_BOUND, "under keys:");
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

  check(!aging || events.size() >= 1, "the idle rule never expired under keys every cycle");
  if (aging && events.size() == 0) begin
    // whether the scanner was only starved: the event after the keys stop
    longint stopped;
    stopped = cycle;
    while (events.size() == 0 && cycle - stopped < 2 * tick + 8 * RULE_IDS) begin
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
            seen[idx] - inserted_idle <= 2 * tick + 8 * RULE_IDS + EVENT_POLL + 200,
        $sformatf(
        "event kind %0d rule %0d after %0d cycles (tick %0d)",
        events[idx].kind,
        events[idx].rule_id,
        seen[idx] - inserted_idle,
        tick
        ));
  end
  check(events.size() <= (aging ? 1 : 0), $sformatf(
        "%0d events, only the idle rule may expire (aging %0d)", events.size(), aging));
  note($sformatf("keys accepted in %0d of %0d cycles", ready_cycles, watched_cycles));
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
  // rule IDs from 100 up for the inserts, so none takes the hot rule's ID
  next_rule_id = 100;
  hot.key = random_key();
  hot.rule_id = 7;
  hot.unit = 0;
  exact_cmd(CMD_EXACT_INSERT, 0, hot.key, 7, 100, random_action(), 0, rec);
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
  start_up();
  watch_reserve(3);
  // every field enabled, so random keys stay distinct in every bank
  for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
    set_profile(bank, '1, 32, 32, 32'h5EED_0000 + bank);
  end
  u_host.poll_gap = 1;
  u_host.check_cpl_data = 1'b0;
  u_host.reg_write(REG_AGE_TICK, 4 * RULE_IDS);

  for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
    inv_key_t keys[$];
    int unsigned placed;
    int unsigned scanned;
    bit full;
    full = 1'b0;
    placed = 0;
    scanned = u_host.history.size();
    while (!full) begin
      inv_key_t value;
      // random in the low 64 bits only, so an insert stages two key words
      value = '0;
      value[63:0] = {rng.next(), rng.next()};
      // one action and priority per bank, so the staging registers that
      // change per insert are two key words and the rule ID
      exact_cmd(CMD_EXACT_INSERT, bank, value, bank * BANK_ENTRIES + placed + 1, 100 + bank,
                forward_action(bank), 0, rec);
      keys.push_back(value);
      while (u_host.outstanding.size() > 5) @(posedge clk);
      // the first FULL ends the fill of this bank
      while (scanned < u_host.history.size() && u_host.history[scanned].done) begin
        if (u_host.history[scanned].status == ST_FULL) full = 1'b1;
        scanned++;
      end
      placed++;
      if (placed > BANK_ENTRIES + STASH_ENTRIES + 16) begin
        fail($sformatf("bank %0d took %0d inserts without FULL", bank, placed));
        break;
      end
    end
    u_host.wait_all(100000);
    note($sformatf(
         "bank %0d: %0d entries at its first FULL (%0d%%)",
         bank,
         model.live_entries(
             bank
         ),
         model.live_entries(
             bank
         ) * 100 / BANK_ENTRIES
         ));
    check(model.live_entries(bank) * 100 >= 90 * BANK_ENTRIES, $sformatf(
          "bank %0d full at %0d of %0d entries", bank, model.live_entries(bank), BANK_ENTRIES));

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

  // no expiry event for any refused rule over several ticks
  repeat (3 * 4 * RULE_IDS) @(posedge clk);
  begin
    inv_evt_t events[$];
    longint   seen  [$];
    read_events(events, seen);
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
              cmd.profile.field_en = 13'(rng.next());
              cmd.profile.src_prefix = 6'(rng.below(34));
              cmd.profile.dst_prefix = 6'(rng.below(34));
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
// Dispatch
// =============================================================================
// Each test runs in a process of its own, which keeps every compiled
// process small.
bit start_test = 1'b0;
bit test_finished = 1'b0;

function automatic bit test_exists(string name);
  case (name)
    "smoke", "worked_example", "reserve_updates", "lane_toggle", "table_fill", "random":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

initial begin
  wait (start_test);
  if (test_name == "smoke") begin
    test_smoke();
    test_finished = 1'b1;
  end
end

initial begin
  wait (start_test);
  if (test_name == "worked_example") begin
    test_worked_example();
    test_finished = 1'b1;
  end
end

initial begin
  wait (start_test);
  if (test_name == "reserve_updates") begin
    test_reserve_updates();
    test_finished = 1'b1;
  end
end

initial begin
  wait (start_test);
  if (test_name == "lane_toggle") begin
    test_lane_toggle();
    test_finished = 1'b1;
  end
end

initial begin
  wait (start_test);
  if (test_name == "table_fill") begin
    test_table_fill();
    test_finished = 1'b1;
  end
end

initial begin
  wait (start_test);
  if (test_name == "random") begin
    test_random();
    test_finished = 1'b1;
  end
end
