// =============================================================================
// tb_fce_nic_spec_age.svh : specification trace tests, commands, counters and aging
// =============================================================================

// =============================================================================
// Aging helpers
// =============================================================================
localparam int unsigned AGE_POLL = 200;

// A pass visits at most one rule ID every two cycles, so the next pass
// starts no earlier than this many cycles after the start of the last.
function automatic longint pass_floor();
  /* verilator no_inline_task */
  return 2 * (longint'(RULE_IDS) - 1);
endfunction

// Ternary rules that no frame hits, with timeouts 1 to count, all written
// before the tick is set. Marker m then expires in pass m exactly, so the
// order of the event log places every other event of the run in its pass.
task automatic add_markers(input int unsigned count, ref int unsigned ids[$]);
  ids.delete();
  for (int unsigned timeout = 1; timeout <= count; timeout++) begin
    inv_cmd_rec  rec;
    int unsigned rule_id;
    rule_id = alloc_rule();
    idle_rule(alloc_slot(), rule_id, timeout, rec);
    ids.push_back(rule_id);
  end
endtask

// every marker expires once, in order, and pass m starts no earlier than
// (m - 1) times period after the tick was set
function automatic void check_markers(const ref int unsigned ids[$], input longint started,
                                      input longint period, input string what);
  int last;
  last = -1;
  foreach (ids[idx]) begin
    int at;
    at = find_event(ids[idx]);
    check(at > last && events_of(ids[idx]) == 1, $sformatf(
          "%s: marker of timeout %0d expired %0d times, at log entry %0d after %0d",
          what,
          idx + 1,
          events_of(
              ids[idx]
          ),
          at,
          last
          ));
    if (at < 0) continue;
    last = at;
    check(evt_log[at].seen >= started + longint'(idx) * period, $sformatf(
          {
            "%s: marker of timeout %0d expired %0d cycles after the tick was set, pass %0d ",
            "starts %0d cycles after at the earliest"
          },
          what,
          idx + 1,
          evt_log[at].seen - started,
          idx + 1,
          longint'(idx) * period
          ));
    note($sformatf(
         "%s: marker of timeout %0d expired %0d cycles after the tick was set",
         what,
         idx + 1,
         evt_log[at].seen - started
         ));
  end
endfunction

// the rule expired exactly once, after marker low and before marker high
// (timeouts, so the markers of passes low and high)
function automatic void check_in_pass(input int unsigned rule_id, const ref int unsigned ids[$],
                                      input int unsigned low, input int unsigned high,
                                      input string what);
  int at;
  int after;
  int upper;
  at = find_event(rule_id);
  after = find_event(ids[low-1]);
  upper = find_event(ids[high-1]);
  check(events_of(rule_id) == 1 && at > after && after >= 0 && upper > at, $sformatf(
        {
          "%s: rule %0d expired %0d times, at log entry %0d, markers of passes %0d and %0d ",
          "at %0d and %0d"
        },
        what,
        rule_id,
        events_of(
            rule_id
        ),
        at,
        low,
        high,
        after,
        upper
        ));
endfunction

function automatic bit is_listed(int unsigned rule_id, const ref int unsigned ids[$]);
  foreach (ids[idx]) if (ids[idx] == rule_id) return 1'b1;
  return 1'b0;
endfunction

// =============================================================================
// spec_idle_timers
// =============================================================================
// Seven markers run with a tick of one cycle, so passes follow each other.
// Around them:
//   victims  timeout 5, an exact and a ternary rule, aimed at by refused
//            commands after pass 1 (timeout 1) and after pass 3 (timeout 60),
//            must expire in pass 5
//   full     sixteen flows of one hash that fill both buckets and the stash
//            of bank 0, the first of timeout 5 and hit before the first
//            pass, named by the same refused commands and by inserts of a
//            new flow of their hash that complete FULL, must expire in pass 6
//            and keep its action and counters
//   deleted  deleted in pass 1, two of their IDs reused without a timeout,
//            must never expire
//   reported timeout 1, hit after its event, must not expire again
//   held     hit before the first pass, then read, read with clear, modified
//            and followed by other inserts, must expire in pass 2
localparam int unsigned TIMER_MARKERS = 7;
localparam int unsigned VICTIM_TIMEOUT = 5;
localparam int unsigned HELD_LOW_ID = 3;
localparam int unsigned SAME_HASH_FLOWS = 2 * BUCKET_SLOTS + STASH_SLOTS;

// refused commands aimed at the victims, each carrying the timeout
task automatic refused_on_victims(input inv_key_t exact_key, input int unsigned exact_id,
                                  input int unsigned slot, input int unsigned tcam_id,
                                  input inv_key_t full_victim_key,
                                  input int unsigned full_victim_id, input inv_key_t full_key,
                                  input int unsigned timeout);
  inv_cmd_t cmd;
  inv_action_t reserved;
  int unsigned free_slot;
  int unsigned full_percent;
  reserved = forward_to(6);
  reserved.kind = inv_act_kind_e'(2'd3);
  free_slot = alloc_slot();

  // exact victim
  cmd = blank_cmd(CMD_EXACT_INSERT);
  cmd.bank = 0;
  cmd.key = exact_key;
  cmd.rule_id = RULE_ID_W'(alloc_rule());
  cmd.prio = 700;
  cmd.timeout = TIMEOUT_W'(timeout);
  cmd.action = forward_to(7);
  u_host.expect_status(cmd, ST_EXISTS, "insert of the exact victim's key under a new rule ID",
                       1'b1);
  cmd.rule_id = RULE_ID_W'(exact_id);
  u_host.expect_status(cmd, ST_EXISTS, "insert of the exact victim's key and rule ID", 1'b1);
  cmd.rule_id = RULE_ID_W'(tcam_id);
  u_host.expect_status(cmd, ST_EXISTS,
                       "insert of the exact victim's key with the ternary victim's ID", 1'b1);
  cmd.key = key_of(random_flow(0), 0);
  cmd.rule_id = RULE_ID_W'(exact_id);
  cmd.action = reserved;
  u_host.expect_status(cmd, ST_BAD_ARG, "insert with the exact victim's rule ID and action kind 3",
                       1'b1);
  cmd = blank_cmd(CMD_EXACT_MODIFY);
  cmd.bank = 0;
  cmd.key = exact_key;
  cmd.prio = 700;
  cmd.timeout = TIMEOUT_W'(timeout);
  cmd.action = reserved;
  u_host.expect_status(cmd, ST_BAD_ARG, "modify of the exact victim with action kind 3", 1'b1);
  if (NUM_BANKS < 8) begin
    cmd.bank   = BANK_W'(NUM_BANKS);
    cmd.action = forward_to(7);
    u_host.expect_status(cmd, ST_BAD_ARG, "modify of the exact victim's key in bank NUM_BANKS",
                         1'b1);
    cmd = blank_cmd(CMD_EXACT_DELETE);
    cmd.bank = BANK_W'(NUM_BANKS);
    cmd.key = exact_key;
    u_host.expect_status(cmd, ST_BAD_ARG, "delete of the exact victim's key in bank NUM_BANKS",
                         1'b1);
  end

  // ternary victim
  cmd = blank_cmd(CMD_TCAM_WRITE);
  cmd.slot = TSLOT_W'(slot);
  cmd.key = key_of(random_flow(0), 0);
  cmd.mask = full_mask();
  cmd.rule_id = RULE_ID_W'(tcam_id);
  cmd.prio = 700;
  cmd.timeout = TIMEOUT_W'(timeout);
  cmd.action = forward_to(7);
  u_host.expect_status(cmd, ST_BUSY, "write to the ternary victim's slot with its rule ID", 1'b1);
  cmd.rule_id = RULE_ID_W'(exact_id);
  u_host.expect_status(cmd, ST_BUSY,
                       "write to the ternary victim's slot with the exact victim's ID", 1'b1);
  cmd.retire_en   = 1'b1;
  cmd.retire_slot = TSLOT_W'(slot);
  u_host.expect_status(cmd, ST_BAD_ARG, "write to the ternary victim's slot retiring itself", 1'b1);
  cmd.slot = TSLOT_W'(free_slot);
  cmd.rule_id = RULE_ID_W'(tcam_id);
  cmd.action = reserved;
  u_host.expect_status(cmd, ST_BAD_ARG, "write retiring the ternary victim with action kind 3",
                       1'b1);
  cmd.action  = forward_to(7);
  cmd.rule_id = RULE_ID_W'(RULE_IDS);
  u_host.expect_status(cmd, ST_BAD_ARG, "write retiring the ternary victim with rule ID RULE_IDS",
                       1'b1);
  cmd = blank_cmd(CMD_TCAM_MODIFY);
  cmd.slot = TSLOT_W'(slot);
  cmd.prio = 700;
  cmd.timeout = TIMEOUT_W'(timeout);
  cmd.action = reserved;
  u_host.expect_status(cmd, ST_BAD_ARG, "modify of the ternary victim with action kind 3", 1'b1);

  // full buckets; the model allows FULL only near the occupancy of section
  // 4.1, so it is told to here
  cmd = blank_cmd(CMD_EXACT_INSERT);
  cmd.bank = BANK_W'(FULL_BANK);
  cmd.key = full_victim_key;
  cmd.rule_id = RULE_ID_W'(full_victim_id);
  cmd.prio = 700;
  cmd.timeout = TIMEOUT_W'(timeout);
  cmd.action = forward_to(7);
  u_host.expect_status(cmd, ST_EXISTS, "insert of the full victim's key and rule ID", 1'b1);
  full_percent = model.full_percent;
  model.full_percent = 0;
  cmd.key = full_key;
  cmd.rule_id = RULE_ID_W'(alloc_rule());
  u_host.expect_status(cmd, ST_FULL, "insert into the full buckets under a new rule ID", 1'b1);
  cmd.rule_id = RULE_ID_W'(full_victim_id);
  u_host.expect_status(cmd, ST_FULL, "insert into the full buckets with the full victim's ID",
                       1'b1);
  cmd.rule_id = RULE_ID_W'(exact_id);
  u_host.expect_status(cmd, ST_FULL, "insert into the full buckets with the exact victim's ID",
                       1'b1);
  cmd.rule_id = RULE_ID_W'(tcam_id);
  u_host.expect_status(cmd, ST_FULL, "insert into the full buckets with the ternary victim's ID",
                       1'b1);
  model.full_percent = full_percent;
endtask

task automatic test_spec_idle_timers();
  int unsigned markers[$];
  int unsigned expected[$];
  int unsigned deleted[$];
  inv_frame_spec_t held_spec[2];
  int unsigned held_ids[2];
  inv_frame_spec_t hit_spec;
  int unsigned hit_id;
  inv_frame_spec_t victim_spec;
  inv_key_t victim_key;
  inv_frame_spec_t full_specs[SAME_HASH_FLOWS];
  int unsigned full_ids[SAME_HASH_FLOWS];
  inv_frame_spec_t full_refused;
  logic [31:0] full_target;
  longint unsigned packets;
  longint unsigned bytes;
  int unsigned victim_id;
  int unsigned victim_slot;
  int unsigned victim_tcam_id;
  inv_key_t deleted_keys[2];
  int unsigned deleted_slot;
  inv_cmd_rec rec;
  inv_cmd_t cmd;
  longint started;
  longint deadline;
  bit batch_done[2];
  bit hits_sent;
  start_up();
  setup_profiles();
  evt_log.delete();
  evt_empty_read = cycle;

  // held: hit bits set before the first pass
  held_ids[0] = HELD_LOW_ID;
  held_ids[1] = alloc_rule();
  foreach (held_spec[idx]) begin
    held_spec[idx] = fill_flow();
    exact_insert(0, key_of(held_spec[idx], 0), held_ids[idx], 300, forward_to(5), 1, rec);
    u_host.wait_done(rec, 5000);
    check(rec.status == ST_OK, $sformatf(
          "insert of held rule %0d: %s", held_ids[idx], rec.status.name()));
    send_flow(0, held_spec[idx], 4);
  end

  // full buckets, the first flow armed and hit
  full_target = flow_hash(fill_flow(), FULL_BANK);
  foreach (full_specs[idx]) begin
    full_specs[idx] = flow_with_hash(fill_flow(), FULL_BANK, full_target);
    full_ids[idx] = alloc_rule();
    exact_insert(FULL_BANK, key_of(full_specs[idx], 0), full_ids[idx], 400 + idx,
                 forward_to(16 + idx % 8), (idx == 0) ? VICTIM_TIMEOUT : 0, rec);
    u_host.wait_done(rec, 5000);
    check(rec.status == ST_OK, $sformatf("insert of same-hash flow %0d: %s", idx,
                                         rec.status.name()));
  end
  full_refused = flow_with_hash(fill_flow(), FULL_BANK, full_target);
  send_flow(1, full_specs[0], 4);
  settle();
  stats_read(held_ids[0], 1'b1, rec);
  stats_read(held_ids[1], 1'b0, rec);
  cmd = blank_cmd(CMD_EXACT_MODIFY);
  cmd.bank = 0;
  cmd.key = key_of(held_spec[1], 0);
  cmd.prio = 310;
  cmd.timeout = 1;
  cmd.action = forward_to(5);
  u_host.run_expect(cmd, ST_OK, rec);

  // victims, reported rule, rules to delete, then the markers
  victim_spec = fill_flow();
  victim_key = key_of(victim_spec, 0);
  victim_id  = alloc_rule();
  exact_insert(0, victim_key, victim_id, 200, forward_to(4), VICTIM_TIMEOUT, rec);
  victim_slot = alloc_slot();
  victim_tcam_id = alloc_rule();
  idle_rule(victim_slot, victim_tcam_id, VICTIM_TIMEOUT, rec);
  hit_spec = fill_flow();
  hit_id   = alloc_rule();
  exact_insert(0, key_of(hit_spec, 0), hit_id, 250, forward_to(8), 1, rec);
  for (int idx = 0; idx < 2; idx++) begin
    deleted_keys[idx] = key_of(fill_flow(), 0);
    deleted.push_back(alloc_rule());
    exact_insert(idx, deleted_keys[idx], deleted[idx], 150, forward_to(10), 2, rec);
  end
  deleted_slot = alloc_slot();
  deleted.push_back(alloc_rule());
  idle_rule(deleted_slot, deleted[2], 3, rec);
  add_markers(TIMER_MARKERS, markers);
  u_host.wait_all(20000);

  // tick of one cycle
  started = cycle;
  u_host.reg_write(REG_AGE_TICK, 32'd1);

  // deletes in the first pass, and reuse of two of their IDs without a timeout
  for (int idx = 0; idx < 2; idx++) begin
    cmd = blank_cmd(CMD_EXACT_DELETE);
    cmd.bank = BANK_W'(idx);
    cmd.key = deleted_keys[idx];
    u_host.run_expect(cmd, ST_OK, rec);
  end
  cmd = blank_cmd(CMD_TCAM_DELETE);
  cmd.slot = TSLOT_W'(deleted_slot);
  u_host.run_expect(cmd, ST_OK, rec);
  check(rec.done_cycle < started + pass_floor(), $sformatf(
        "deletes completed %0d cycles after the tick was set, after the first pass",
        rec.done_cycle - started
        ));
  exact_insert(0, key_of(fill_flow(), 0), deleted[0], 150, forward_to(11), 0, rec);
  u_host.wait_done(rec, 5000);
  check(rec.status == ST_OK, $sformatf("reuse of rule ID %0d: %s", deleted[0], rec.status.name()));
  tcam_write(alloc_slot(), key_of(random_flow(0), 0), full_mask(), deleted[2], 150, forward_to(11),
             1'b0, 0, rec);
  u_host.wait_done(rec, 5000);
  check(rec.status == ST_OK, $sformatf("reuse of rule ID %0d: %s", deleted[2], rec.status.name()));

  // refused commands after passes 1 and 3, hits after the first event
  deadline   = started + TIMER_MARKERS * (age_pass_bound() + 1) + 20000;
  batch_done = '{1'b0, 1'b0};
  hits_sent  = 1'b0;
  while (find_event(
      markers[TIMER_MARKERS-1]
  ) < 0 && cycle <= deadline) begin
    repeat (AGE_POLL) @(posedge clk);
    poll_events();
    if (!batch_done[0] && find_event(markers[0]) >= 0) begin
      refused_on_victims(victim_key, victim_id, victim_slot, victim_tcam_id,
                         key_of(full_specs[0], 0), full_ids[0], key_of(full_refused, 0), 1);
      batch_done[0] = 1'b1;
    end
    if (!batch_done[1] && find_event(markers[2]) >= 0) begin
      refused_on_victims(victim_key, victim_id, victim_slot, victim_tcam_id,
                         key_of(full_specs[0], 0), full_ids[0], key_of(full_refused, 0), 60);
      batch_done[1] = 1'b1;
    end
    if (!hits_sent && find_event(hit_id) >= 0) begin
      send_flow(0, hit_spec, 6);
      hits_sent = 1'b1;
    end
  end
  repeat (AGE_POLL) @(posedge clk);
  poll_events();
  u_host.reg_write(REG_AGE_TICK, 32'd0);
  check(
      batch_done[0] && batch_done[1] && hits_sent, $sformatf(
      "run ended early: refused batches %b%b, hits sent %b", batch_done[1], batch_done[0], hits_sent
      ));

  // markers, pass rate, and each rule in its pass
  check_markers(markers, started, pass_floor(), "tick of one cycle");
  check_in_pass(victim_id, markers, VICTIM_TIMEOUT - 1, VICTIM_TIMEOUT + 1, "exact victim");
  check_in_pass(victim_tcam_id, markers, VICTIM_TIMEOUT - 1, VICTIM_TIMEOUT + 1, "ternary victim");
  check_in_pass(full_ids[0], markers, VICTIM_TIMEOUT, VICTIM_TIMEOUT + 2,
                "full victim hit before the first pass");
  foreach (held_ids[idx]) begin
    int at;
    check_in_pass(held_ids[idx], markers, 1, 3, "rule hit before the first pass");
    at = find_event(held_ids[idx]);
    if (at >= 0) begin
      check(evt_log[at].seen >= started + pass_floor(), $sformatf(
            {
              "rule %0d hit before the first pass expired %0d cycles after the tick was set, ",
              "before pass 2"
            },
            held_ids[idx],
            evt_log[at].seen - started
            ));
    end
  end
  check(events_of(hit_id) == 1, $sformatf(
        "rule %0d hit after its event expired %0d times", hit_id, events_of(hit_id)));
  foreach (deleted[idx]) begin
    check(events_of(deleted[idx]) == 0, $sformatf(
          "deleted rule ID %0d expired %0d times", deleted[idx], events_of(deleted[idx])));
  end

  // no other event
  expected = markers;
  expected.push_back(victim_id);
  expected.push_back(victim_tcam_id);
  expected.push_back(held_ids[0]);
  expected.push_back(held_ids[1]);
  expected.push_back(hit_id);
  expected.push_back(full_ids[0]);
  foreach (evt_log[idx]) begin
    check(is_listed(evt_log[idx].entry.rule_id, expected
          ) && evt_log[idx].entry.kind == EVT_EXPIRY && evt_log[idx].entry.info == 0, $sformatf(
          "event kind %0d info %h for rule %0d",
          evt_log[idx].entry.kind,
          evt_log[idx].entry.info,
          evt_log[idx].entry.rule_id
          ));
  end
  settle();
  check_stats(hit_id);
  check_stats(held_ids[0]);
  check_stats(held_ids[1]);

  // victims keep their actions and counters, and the refused flow misses
  send_flow(0, victim_spec, 3);
  foreach (full_specs[idx]) send_flow(1, full_specs[idx], (idx == 0) ? 3 : 1);
  send_flow(0, full_refused, 2);
  settle();
  read_counts(victim_id, packets, bytes);
  check(packets == 3, $sformatf("exact victim counted %0d packets, 3 frames sent", packets));
  read_counts(full_ids[0], packets, bytes);
  check(packets == 7, $sformatf("full victim counted %0d packets, 7 frames sent", packets));
  check_stats(victim_id);
  check_stats(full_ids[0]);
endtask

// =============================================================================
// spec_aging_pass
// =============================================================================
// Skipped ticks: with a tick just shorter than the shortest pass, the tick
// after a pass start always falls inside the pass, so passes start at most
// every second tick. Eight markers are used because a pass that runs a little
// fast still skips about every other tick, and five passes hide the drift.
localparam int unsigned SKIP_MARKERS = 8;

// The race: rules of timeout 1 are deleted around the cycle in which the
// scan reports them. Each target has a leader, a rule some hundred IDs
// away that the scan reports shortly before it. A first pass finds when
// each rule is reported. In each later pass the target is deleted at its
// own offset from that time, counted from its leader's event in the same
// pass, so that host traffic that slows the scan does not move the aim.
// Both rules are then armed again for the next pass.
localparam int unsigned RACE_PAIR_IDS = 200;
localparam int unsigned RACE_GROUP_IDS = 600;
localparam int unsigned RACE_PAIRS = 24;
localparam int unsigned RACE_LEAD = 200;
localparam int RACE_OFFSET_LOW = -90;
localparam int unsigned RACE_OFFSET_STEP = 3;
localparam int unsigned RACE_OFFSETS = 41;
localparam int unsigned RACE_SETTLE = 300;
localparam int unsigned RACE_TAIL = 60;

typedef struct {
  int unsigned rule_id;
  int          unit;
  int unsigned slot;
  inv_key_t    key;
  longint      seen;
  longint      offset;
} race_rule_t;

// earliest rise of irq_o in a window, -1 if none
function automatic longint rise_in(longint low, longint high);
  foreach (irq_rises[idx])
  if (irq_rises[idx] >= low && irq_rises[idx] <= high) return irq_rises[idx];
  return -1;
endfunction

task automatic race_install(input race_rule_t rule, input bit modify);
  inv_cmd_t   cmd;
  inv_cmd_rec rec;
  if (rule.unit >= 0) begin
    cmd = blank_cmd(modify ? CMD_EXACT_MODIFY : CMD_EXACT_INSERT);
    cmd.bank = BANK_W'(rule.unit);
    cmd.key = rule.key;
  end else begin
    cmd = blank_cmd(modify ? CMD_TCAM_MODIFY : CMD_TCAM_WRITE);
    cmd.slot = TSLOT_W'(rule.slot);
    cmd.key = rule.key;
    cmd.mask = full_mask();
  end
  cmd.rule_id = RULE_ID_W'(rule.rule_id);
  cmd.prio = 40;
  cmd.timeout = 1;
  cmd.action = forward_to(2);
  u_host.run_expect(cmd, ST_OK, rec);
endtask

// An expiry event raises irq_o by two cycles after the read that sees it.
// Ternary rules of timeout 1 spread over the rule IDs report one at a time
// in the first pass of a tick of one cycle. STATUS is read back to back
// with only the evt cause enabled, and each event is popped once seen.
localparam int unsigned RISE_RULES = 16;

task automatic event_rises();
  race_rule_t rules[$];
  int unsigned reported[int unsigned];
  int unsigned strays;
  longint deadline;
  rise_slack.delete();
  for (int unsigned idx = 0; idx < RISE_RULES; idx++) begin
    race_rule_t rule;
    rule.rule_id = 5 + idx * (RULE_IDS / RISE_RULES);
    rule.unit = -1;
    rule.slot = alloc_slot();
    rule.key = key_of(fill_flow(), 0);
    race_install(rule, 1'b0);
    rules.push_back(rule);
  end
  u_host.poll_enable = 1'b0;
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_EVT);
  u_host.reg_write(REG_AGE_TICK, 32'd1);
  deadline = cycle + 2 * age_pass_bound();
  strays = 0;
  while (reported.size() < RISE_RULES && cycle < deadline) begin
    snapshot_t shots[$];
    longint quiet_from;
    logic quiet_irq;
    logic [31:0] value;
    repeat (IRQ_DELAY + 1) @(posedge clk);
    quiet_from = cycle;
    quiet_irq = irq;
    do begin
      inv_bus_req req;
      snapshot_t shot;
      u_host.u_master.read_from(REG_STATUS, 0, req);
      shot.accepted = req.accepted;
      shot.done = req.done;
      shot.cpl_level = req.data[STATUS_CPL_LEVEL+:5];
      shot.evt_level = req.data[STATUS_EVT_LEVEL+:5];
      shots.push_back(shot);
    end while (shots[shots.size()-1].evt_level == 0 && cycle < deadline);
    repeat (IRQ_DELAY + 1) @(posedge clk);
    check_event_rise(shots, quiet_from, quiet_irq, "expiry event");

    // pop what came
    do begin
      u_host.reg_read(REG_EVT_HEAD, value);
      if (!value[0]) break;
      u_host.reg_read(REG_EVT_RULE, value);
      if (reported.exists(value)) reported[value]++;
      else reported[value] = 1;
      u_host.reg_write(REG_EVT_POP, 32'h1);
    end while (1'b1);
  end
  u_host.reg_write(REG_AGE_TICK, 32'd0);
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);
  u_host.poll_enable = 1'b1;
  foreach (rules[idx]) begin
    check(reported.exists(rules[idx].rule_id) && reported[rules[idx].rule_id] == 1, $sformatf(
          "rule %0d of timeout 1 reported %0d times in a pass", rules[idx].rule_id,
          reported.exists(rules[idx].rule_id) ? reported[rules[idx].rule_id] : 0));
  end
  foreach (reported[rule_id]) begin
    bit known;
    known = 1'b0;
    foreach (rules[idx]) if (rules[idx].rule_id == rule_id) known = 1'b1;
    if (!known) strays++;
  end
  check(strays == 0, $sformatf("%0d events of rules not installed", strays));
  check(rise_slack.size() >= RISE_RULES / 2, $sformatf(
        "irq_o rise timed for %0d of %0d events", rise_slack.size(), RISE_RULES));
  rise_slack.sort();
  note($sformatf(
       "expiry events: %0d rises of irq_o timed, %0d to %0d cycles before the latest cycle allowed",
       rise_slack.size(),
       (rise_slack.size() != 0) ? rise_slack[0] : -1,
       (rise_slack.size() != 0) ? rise_slack[rise_slack.size()-1] : -1
       ));
endtask

// events polled until a new one is in, returning the rise of irq_o for it
task automatic race_next_event(input longint deadline, output int first, output longint rise);
  int known;
  known = evt_log.size();
  first = -1;
  rise  = -1;
  while (cycle <= deadline && first < 0) begin
    while (!irq && cycle <= deadline) @(posedge clk);
    poll_events();
    if (evt_log.size() > known) begin
      first = known;
      rise  = rise_in(evt_log[known].after - IRQ_DELAY, evt_log[known].seen + IRQ_DELAY);
    end
  end
endtask

// rise of irq_o for a logged event, -1 when it was popped with another one
function automatic longint alone_rise(int at);
  foreach (evt_log[idx]) if (idx != at && evt_log[idx].after == evt_log[at].after) return -1;
  return rise_in(evt_log[at].after - IRQ_DELAY, evt_log[at].seen + IRQ_DELAY);
endfunction

// the rule's first event from log entry since on, polled for if not in yet
task automatic race_wait_rule(input int unsigned rule_id, input int since, input longint deadline,
                              output int at, output longint rise);
  at = -1;
  for (int item = since; item < evt_log.size() && at < 0; item++) begin
    if (evt_log[item].entry.rule_id == rule_id) at = item;
  end
  while (at < 0 && cycle <= deadline) begin
    int first;
    race_next_event(deadline, first, rise);
    if (first < 0) break;
    for (int item = first; item < evt_log.size() && at < 0; item++) begin
      if (evt_log[item].entry.rule_id == rule_id) at = item;
    end
  end
  rise = (at < 0) ? -1 : alone_rise(at);
endtask

task automatic test_spec_aging_pass();
  int unsigned markers[$];
  race_rule_t rules[$];
  race_rule_t leaders[$];
  race_rule_t targets[$];
  int since[$];
  longint started;
  longint tick;
  longint deadline;
  int unsigned count;
  int unsigned trials;
  int unsigned event_first;
  int unsigned delete_first;
  int latest_none;
  int earliest_event;
  int unsigned same_snapshot;
  longint widest_gap;

  // skipped ticks
  start_up();
  evt_log.delete();
  evt_empty_read = cycle;
  add_markers(SKIP_MARKERS, markers);
  tick = pass_floor() - 1;
  started = cycle;
  u_host.reg_write(REG_AGE_TICK, 32'(tick));
  deadline = started + SKIP_MARKERS * (age_pass_bound() + tick) + 20000;
  wait_event(markers[SKIP_MARKERS-1], deadline, AGE_POLL);
  u_host.reg_write(REG_AGE_TICK, 32'd0);
  check_markers(markers, started, 2 * tick, $sformatf("tick of %0d cycles", tick));
  foreach (markers[idx]) begin
    int at;
    at = find_event(markers[idx]);
    if (at < 0) continue;
    check(evt_log[at].after <= started + longint'(idx + 1) * (age_pass_bound() + tick), $sformatf(
          "marker of timeout %0d expired %0d cycles after the tick was set, pass bound %0d",
          idx + 1,
          evt_log[at].after - started,
          longint'(idx + 1) * (age_pass_bound() + tick)
          ));
  end
  check(evt_log.size() == SKIP_MARKERS, $sformatf(
        "%0d events with %0d markers", evt_log.size(), SKIP_MARKERS));

  // race: pairs of rules spread over the rule IDs, exact and ternary in turn
  start_up();
  setup_profiles();
  evt_log.delete();
  evt_empty_read = cycle;
  irq_rises.delete();
  u_host.poll_gap = 0;
  count = RULE_IDS / RACE_GROUP_IDS;
  if (count > RACE_PAIRS) count = RACE_PAIRS;
  for (int unsigned idx = 0; idx < 2 * count; idx++) begin
    race_rule_t rule;
    rule.rule_id = (idx / 2) * RULE_IDS / count + RACE_GROUP_IDS / 4 + (idx % 2) * RACE_PAIR_IDS;
    rule.unit = (idx % 4 < 2) ? -1 : 0;
    rule.slot = (rule.unit < 0) ? alloc_slot() : 0;
    rule.key = key_of(fill_flow(), 0);
    rule.seen = -1;
    rule.offset = 0;
    race_install(rule, 1'b0);
    rules.push_back(rule);
  end
  u_host.reg_write(REG_IRQ_ENABLE, 32'h2);
  tick = 3 * longint'(RULE_IDS);
  started = cycle;
  u_host.reg_write(REG_AGE_TICK, 32'(tick));

  // first pass: when each rule is reported, alone in the queue
  deadline = started + 2 * (age_pass_bound() + tick);
  for (int unsigned got = 0; got < 2 * count && cycle <= deadline;) begin
    int first;
    longint rise;
    race_next_event(deadline, first, rise);
    if (first < 0) break;
    for (int at = first; at < evt_log.size(); at++) begin
      foreach (rules[idx]) begin
        if (rules[idx].rule_id == evt_log[at].entry.rule_id && rules[idx].seen < 0) begin
          rules[idx].seen = (at == first && evt_log.size() == first + 1) ? rise : -2;
          got++;
        end
      end
    end
  end

  // the earlier rule of each pair leads, the target far enough behind
  for (int unsigned pair = 0; pair < count; pair++) begin
    race_rule_t first;
    race_rule_t second;
    first  = rules[2*pair];
    second = rules[2*pair+1];
    if (first.seen < 0 || second.seen < 0) continue;
    if (second.seen < first.seen) begin
      first  = rules[2*pair+1];
      second = rules[2*pair];
    end
    if (second.seen - first.seen < RACE_LEAD) continue;
    second.offset = second.seen - first.seen;
    leaders.push_back(first);
    targets.push_back(second);
  end
  check(targets.size() != 0, $sformatf("race: %0d pairs, none reported far enough apart", count));
  if (targets.size() == 0) return;
  foreach (targets[idx]) begin
    race_install(leaders[idx], 1'b1);
    race_install(targets[idx], 1'b1);
  end
  note($sformatf(
       "race: %0d pairs, leads of %0d to %0d cycles",
       targets.size(),
       targets[0].offset,
       targets[targets.size()-1].offset
       ));

  // later passes: each target deleted at an offset from its leader's event
  trials = 0;
  event_first = 0;
  delete_first = 0;
  same_snapshot = 0;
  widest_gap = 0;
  rise_slack.delete();
  latest_none = RACE_OFFSET_LOW - 1;
  earliest_event = RACE_OFFSET_LOW + int'(RACE_OFFSET_STEP * RACE_OFFSETS);
  foreach (targets[idx]) since.push_back(evt_log.size());
  while (trials < RACE_OFFSETS && cycle <= deadline + 40 * (age_pass_bound() + tick)) begin
    foreach (targets[idx]) begin
      inv_cmd_t cmd;
      inv_cmd_rec rec;
      int offset;
      int known;
      int at;
      longint lead_rise;
      longint ring;
      longint quiet_from;
      logic quiet_irq;
      longint end_at;
      int base;
      int first_cpl;
      snapshot_t shots[$];
      race_wait_rule(leaders[idx].rule_id, since[idx], cycle + 2 * (age_pass_bound() + tick), at,
                     lead_rise);
      if (at < 0) begin
        fail($sformatf("race: leader rule %0d not reported again", leaders[idx].rule_id));
        trials = RACE_OFFSETS;
        break;
      end
      known = at + 1;
      if (lead_rise < 0) begin
        race_install(leaders[idx], 1'b1);
        since[idx] = evt_log.size();
        continue;
      end
      offset = RACE_OFFSET_LOW + int'(RACE_OFFSET_STEP * (trials % RACE_OFFSETS));
      ring   = lead_rise + targets[idx].offset + offset;
      if (targets[idx].unit >= 0) begin
        cmd = blank_cmd(CMD_EXACT_DELETE);
        cmd.bank = BANK_W'(targets[idx].unit);
        cmd.key = targets[idx].key;
      end else begin
        cmd = blank_cmd(CMD_TCAM_DELETE);
        cmd.slot = TSLOT_W'(targets[idx].slot);
      end

      // The completion and the event are placed by STATUS reads back to
      // back from before the doorbell until the completion is in, and no
      // event is popped while they run.
      poll_events();
      base = evt_log.size();
      u_host.poll_enable = 1'b0;
      repeat (IRQ_DELAY + 1) @(posedge clk);
      quiet_from = cycle;
      quiet_irq = irq;
      rec = u_host.queue_command(cmd, 1'b1);
      rec.ring_at = ring;
      shots.delete();
      first_cpl = -1;
      end_at = lead_rise + targets[idx].offset + ((offset > 0) ? offset : 0) + RACE_TAIL;
      while ((cycle < end_at || first_cpl < 0) && cycle < end_at + 20 * RACE_SETTLE) begin
        inv_bus_req req;
        snapshot_t shot;
        u_host.u_master.read_from(REG_STATUS, 0, req);
        shot.accepted = req.accepted;
        shot.done = req.done;
        shot.cpl_level = req.data[STATUS_CPL_LEVEL+:5];
        shot.evt_level = req.data[STATUS_EVT_LEVEL+:5];
        if (first_cpl < 0 && shot.cpl_level != 0) first_cpl = shots.size();
        if (shots.size() != 0 && shot.accepted - shots[shots.size()-1].accepted > widest_gap) begin
          widest_gap = shot.accepted - shots[shots.size()-1].accepted;
        end
        shots.push_back(shot);
      end
      repeat (IRQ_DELAY + 1) @(posedge clk);
      check_event_rise(shots, quiet_from, quiet_irq, $sformatf(
                       "race: event during the delete of rule %0d", targets[idx].rule_id));
      u_host.poll_enable = 1'b1;
      u_host.wait_done(rec, 20 * RACE_SETTLE);
      check(rec.done && rec.status == ST_OK && first_cpl >= 0, $sformatf(
            "race: delete of rule %0d: %s, completion in snapshot %0d",
            targets[idx].rule_id,
            rec.done ? rec.status.name() : "not done",
            first_cpl
            ));
      repeat (RACE_SETTLE) @(posedge clk);
      poll_events();
      offset = int'(rec.doorbell_cycle - lead_rise - targets[idx].offset);

      // Its event, if any, must be in the queue in every snapshot that
      // shows the completion. An event logged before the snapshots began
      // came first, and one logged after holds the place in the queue that
      // its order among the events logged since gives it.
      at = -1;
      for (int item = known; item < evt_log.size(); item++) begin
        if (evt_log[item].entry.rule_id == targets[idx].rule_id) at = item;
      end
      if (at >= 0) begin
        int first_evt;
        first_evt = -1;
        if (at < base) first_evt = 0;
        else begin
          foreach (shots[shot]) begin
            if (first_evt < 0 && shots[shot].evt_level > at - base) first_evt = shot;
          end
        end
        check(first_evt >= 0 && first_evt <= first_cpl, $sformatf(
              {
                "race: rule %0d deleted by a doorbell at %0d (offset %0d): event queued after ",
                "the completion, completion first in the snapshot answered at %0d, event %s"
              },
              targets[idx].rule_id,
              rec.doorbell_cycle,
              offset,
              (first_cpl >= 0) ? shots[first_cpl].done : -1,
              (first_evt >= 0) ? $sformatf("in the snapshot answered at %0d", shots[first_evt].done) :
                  "in no snapshot"
              ));
        if (first_evt >= 0 && first_evt == first_cpl) same_snapshot++;
        note($sformatf(
             "race: rule %0d, doorbell at offset %0d, event %0d snapshots before the completion",
             targets[idx].rule_id,
             offset,
             first_cpl - first_evt
             ));
        event_first++;
        if (offset < earliest_event) earliest_event = offset;
      end else begin
        note($sformatf(
             {
               "race: rule %0d, doorbell at offset %0d, no event, completion posted %0d to %0d ",
               "cycles after the doorbell"
             },
             targets[idx].rule_id,
             offset,
             (first_cpl > 0) ? shots[first_cpl-1].accepted - rec.doorbell_cycle : 0,
             (first_cpl >= 0) ? shots[first_cpl].done - rec.doorbell_cycle : -1
             ));
        delete_first++;
        if (offset > latest_none) latest_none = offset;
      end
      trials++;
      race_install(targets[idx], 1'b0);
      race_install(leaders[idx], 1'b1);
      since[idx] = evt_log.size();
    end
  end
  u_host.reg_write(REG_AGE_TICK, 32'd0);
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);
  u_host.poll_gap = 4;
  note($sformatf(
       {
         "race: %0d deletes, %0d after the event, %0d before any event, latest doorbell ",
         "without event at offset %0d, earliest with one at %0d"
       },
       trials,
       event_first,
       delete_first,
       latest_none,
       earliest_event
       ));
  note($sformatf(
       {
         "race: %0d events seen first in the snapshot of the completion, snapshots at most ",
         "%0d cycles apart, %0d rises of irq_o timed"
       },
       same_snapshot,
       widest_gap,
       rise_slack.size()
       ));
  check(trials >= RACE_OFFSETS && event_first != 0 && delete_first != 0, $sformatf(
        "race: %0d deletes, %0d after the event and %0d before, the sweep missed the scan",
        trials,
        event_first,
        delete_first
        ));
  settle();
endtask

// =============================================================================
// spec_insert_latency
// =============================================================================
// Inserts into bank 0 while both ports run at line rate: flows that share
// both buckets (ways, then the stash), flows that share one bucket, random
// flows and flows that need a move, then each key again (EXISTS). Each insert is alone and
// irq_o carries only the cpl cause, so it rises within IRQ_DELAY cycles of
// the posting.
localparam int unsigned SHARED_BOTH = 10;
localparam int unsigned SHARED_ONE = 6;
localparam int unsigned KICKED = 3;

task automatic timed_insert(input inv_frame_spec_t spec, input int unsigned bank,
                            input int unsigned rule_id, input inv_status_e status,
                            output longint latency);
  inv_cmd_t cmd;
  inv_cmd_rec rec;
  longint rise;
  cmd = blank_cmd(CMD_EXACT_INSERT);
  cmd.bank = BANK_W'(bank);
  cmd.key = key_of(spec, 0);
  cmd.rule_id = RULE_ID_W'(rule_id);
  cmd.prio = PRIO_W'(1000 + rule_id % 100);
  cmd.timeout = 0;
  cmd.action = forward_to(rule_id % 16);
  u_host.run(cmd, rec);
  latency = 0;
  rise = -1;
  foreach (irq_rises[idx]) begin
    if (irq_rises[idx] >= rec.accept_cycle && irq_rises[idx] <= rec.done_cycle + IRQ_DELAY) begin
      rise = irq_rises[idx];
    end
  end
  check(rec.done && rec.status == status, $sformatf(
        "insert of rule %0d: %s, %s expected",
        rule_id,
        rec.done ? rec.status.name() : "no completion",
        status.name()
        ));
  check(rise >= 0, $sformatf("insert of rule %0d raised no irq_o edge", rule_id));
  if (rise < 0) return;

  // the posting lies between rise - IRQ_DELAY and rise
  check(rise - IRQ_DELAY - rec.response_cycle <= INSERT_BOUND, $sformatf(
        "insert of rule %0d (%s) posted %0d to %0d cycles after its doorbell response, bound %0d",
        rule_id,
        rec.status.name(),
        rise - IRQ_DELAY - rec.response_cycle,
        rise - rec.response_cycle,
        INSERT_BOUND
        ));
  latency = rise - rec.response_cycle;
endtask

task automatic test_spec_insert_latency();
  inv_frame_spec_t flows[$];
  int unsigned ids[$];
  int unsigned banks[$];
  logic [31:0] target;
  logic [15:0] kick_low;
  logic [15:0] kick_high;
  longint worst[2];
  bit stop;
  start_up();
  setup_profiles();
  install_flows(8, 1'b0, 25);
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1);
  irq_rises.delete();

  // flows: both buckets shared, bucket A shared, bucket B shared, random
  target = rng.next();
  for (int idx = 0; idx < int'(SHARED_BOTH); idx++) begin
    flows.push_back(flow_with_hash(fill_flow(), 0, target));
    banks.push_back(0);
  end
  for (int idx = 0; idx < int'(SHARED_ONE); idx++) begin
    flows.push_back(flow_with_hash(fill_flow(), 0, {16'(rng.next()), target[15:0]}));
    banks.push_back(0);
    flows.push_back(flow_with_hash(fill_flow(), 0, {target[31:16], 16'(rng.next())}));
    banks.push_back(0);
    flows.push_back(fill_flow());
    banks.push_back(idx % NUM_BANKS);
  end

  // A bucket filled from its A side, a B bucket filled from its B side
  // (their A bucket being the shared one), then keys that hash to both, so
  // each must move a resident of the A bucket to its own B bucket.
  kick_low  = 16'(rng.next());
  kick_high = 16'(rng.next());
  for (int idx = 0; idx < int'(BUCKET_SLOTS); idx++) begin
    flows.push_back(flow_with_hash(fill_flow(), 0, {16'(rng.next()), kick_low}));
    banks.push_back(0);
  end
  for (int idx = 0; idx < int'(BUCKET_SLOTS); idx++) begin
    flows.push_back(flow_with_hash(fill_flow(), 0, {kick_high, target[15:0]}));
    banks.push_back(0);
  end
  for (int idx = 0; idx < int'(KICKED); idx++) begin
    flows.push_back(flow_with_hash(fill_flow(), 0, {kick_high, kick_low}));
    banks.push_back(0);
  end

  worst = '{0, 0};
  stop  = 1'b0;
  fork
    begin
      int unsigned lengths[$];
      lengths = '{64, 65};
      stream_traffic(stop, lengths);
    end
    begin
      repeat (200) @(posedge clk);
      foreach (flows[idx]) begin
        longint latency;
        ids.push_back(alloc_rule());
        timed_insert(flows[idx], banks[idx], ids[idx], ST_OK, latency);
        if (latency > worst[0]) worst[0] = latency;
      end
      foreach (flows[idx]) begin
        longint latency;
        timed_insert(flows[idx], banks[idx], (idx % 2 == 0) ? ids[idx] : alloc_rule(), ST_EXISTS,
                     latency);
        if (latency > worst[1]) worst[1] = latency;
      end
      stop = 1'b1;
    end
  join
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);
  note(
      $sformatf(
      "insert under line rate: worst %0d cycles to irq_o for OK, %0d for EXISTS", worst[0], worst[1]
      ));

  // the new rules hit
  foreach (flows[idx]) begin
    inv_frame_spec_t spec;
    spec = flows[idx];
    spec.length = 64;
    send_frame(make_frame(0, spec));
  end
  settle();
  foreach (ids[idx]) check_stats(ids[idx]);
endtask

// =============================================================================
// spec_counter_wrap64
// =============================================================================
// Rule counters near 2^64 are counted across the wrap. The values are
// written into both lanes of the counter memory by hierarchical name,
// because no run can count that far. Each row is {packets, bytes, hit}.
localparam int unsigned WRAP_FRAMES = 5;

task automatic preload_counters(input int unsigned rule_id, input logic [63:0] packets[2],
                                input logic [63:0] bytes[2]);
  logic [128:0] row;
`ifndef INV_GATE_NETLIST
  row = u_dut.u_stats.g_lane[0].u_ram.g_flops.mem_q[rule_id];
  u_dut.u_stats.g_lane[0].u_ram.g_flops.mem_q[rule_id] = {packets[0], bytes[0], row[0]};
  row = u_dut.u_stats.g_lane[1].u_ram.g_flops.mem_q[rule_id];
  u_dut.u_stats.g_lane[1].u_ram.g_flops.mem_q[rule_id] = {packets[1], bytes[1], row[0]};
`else
  fail("counter preload needs the RTL hierarchy");
`endif
  model.counter_of(rule_id).preset(packets[0] + packets[1], bytes[0] + bytes[1]);
endtask

task automatic wrap_read(input int unsigned rule_id, input bit clear,
                         input longint unsigned packets, input longint unsigned bytes,
                         input string what);
  inv_cmd_rec rec;
  stats_read(rule_id, clear, rec);
  check(rec.done && rec.status == ST_OK && rec.data0 == packets && rec.data1 == bytes, $sformatf(
        "%s: rule %0d read %h packets %h bytes, %h and %h expected",
        what,
        rule_id,
        rec.data0,
        rec.data1,
        packets,
        bytes
        ));
endtask

task automatic test_spec_counter_wrap64();
  flow_t exact_flow;
  flow_t tcam_flow;
  inv_cmd_rec rec;
  logic [63:0] packets[2];
  logic [63:0] bytes[2];
  longint unsigned want_packets[2];
  longint unsigned want_bytes[2];
  start_up();
  setup_profiles();

  // an exact rule hit on port 0, a ternary rule without in_port on both
  add_flow_rule(random_flow(0), 0, forward_to(3), 100, exact_flow);
  tcam_flow.spec = random_flow(0);
  tcam_flow.rule_id = alloc_rule();
  tcam_flow.slot = alloc_slot();
  tcam_flow.unit = -1;
  begin
    inv_key_t mask;
    mask = full_mask();
    mask.in_port = '0;
    tcam_write(tcam_flow.slot, key_of(tcam_flow.spec, 0), mask, tcam_flow.rule_id, 90, forward_to(4
               ), 1'b0, 0, rec);
  end
  u_host.wait_all(10000);
  settle();

  // both lanes of both rules a few counts short of the wrap
  packets = '{64'hFFFF_FFFF_FFFF_FFFC, 64'hFFFF_FFFF_FFFF_FFFF};
  bytes   = '{64'hFFFF_FFFF_FFFF_FF38, 64'hFFFF_FFFF_FFFF_FFFF};
  preload_counters(exact_flow.rule_id, packets, bytes);
  want_packets[0] = packets[0] + packets[1];
  want_bytes[0] = bytes[0] + bytes[1];
  packets = '{64'hFFFF_FFFF_FFFF_FFFD, 64'hFFFF_FFFF_FFFF_FFFE};
  bytes = '{64'hFFFF_FFFF_FFFF_FF9C, 64'hFFFF_FFFF_FFFF_FFC0};
  preload_counters(tcam_flow.rule_id, packets, bytes);
  want_packets[1] = packets[0] + packets[1];
  want_bytes[1]   = bytes[0] + bytes[1];
  wrap_read(exact_flow.rule_id, 1'b0, want_packets[0], want_bytes[0], "preloaded exact rule");
  wrap_read(tcam_flow.rule_id, 1'b0, want_packets[1], want_bytes[1], "preloaded ternary rule");

  // frames across the wrap, every lane included
  for (int idx = 0; idx < int'(2 * WRAP_FRAMES); idx++) begin
    inv_frame_spec_t spec;
    spec = exact_flow.spec;
    spec.length = 60 + int'(rng.below(100));
    send_frame(make_frame(0, spec));
    want_packets[0]++;
    want_bytes[0] += spec.length;
  end
  for (int idx = 0; idx < int'(2 * WRAP_FRAMES); idx++) begin
    inv_frame_spec_t spec;
    spec = tcam_flow.spec;
    spec.length = 60 + int'(rng.below(100));
    send_frame(make_frame(idx % 2, spec));
    want_packets[1]++;
    want_bytes[1] += spec.length;
  end
  settle();
  check(
      want_packets[0] < 64 && want_packets[1] < 64 && want_bytes[0] < 4096 && want_bytes[1] < 4096,
      "the frames did not carry the counters across the wrap");
  wrap_read(exact_flow.rule_id, 1'b0, want_packets[0], want_bytes[0], "exact rule after the wrap");
  wrap_read(tcam_flow.rule_id, 1'b1, want_packets[1], want_bytes[1],
            "ternary rule after the wrap, with clear");

  // counting goes on from the wrapped and the cleared values
  send_flow(0, exact_flow.spec, 3);
  send_flow(1, tcam_flow.spec, 3);
  settle();
  check_stats(exact_flow.rule_id);
  check_stats(tcam_flow.rule_id);
  read_counts(tcam_flow.rule_id, want_packets[1], want_bytes[1]);
  check(want_packets[1] == 3, $sformatf(
        "ternary rule counted %0d packets after its clear, 3 sent", want_packets[1]));
endtask
