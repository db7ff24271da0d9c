// =============================================================================
// tb_fce_lookup_spec_age.svh : aging against commands, refused inserts and the tick
// =============================================================================

// =============================================================================
// spec_age_collision
// =============================================================================
// Each target rule R is placed between two rules R - 1 and R + 1 of timeout
// 0, whose aging entries change at every visit. The entries of the three are
// logged by hierarchical name, which shows where the entry write of a
// command on R fell against the scan write of R in the same pass. Writes
// two cycles apart mean that the command and the visit took consecutive
// slots of the read-modify-write pipeline, and the test counts both orders.
// The checks themselves are on the event queue. A pacer rule of timeout 0,
// about 200 IDs below R, times the doorbell: once the pacer is written, the
// visit of R is predicted from the distance between the two in the last
// pass in which no command came between them, and the doorbell is swept
// over it. A target runs one trial in a pass and is set up for its next
// trial in the pass after, once that pass has visited it. Every other
// target is kept in the stash of bank 0, behind eight rules of the same
// hash that fill both of its buckets. The trials, in turn:
//
//   0  EXACT_MODIFY from timeout 0 to 1     exactly one event
//   1  EXACT_INSERT with timeout 1          exactly one event
//   2  EXACT_DELETE one visit after a       no event
//      modify to timeout 2
//   3  EXACT_DELETE of a due rule           at most one event, never queued
//      (timeout 1)                          after the completion
localparam int unsigned COLLISION_KINDS = 4;
localparam int unsigned COLLISION_SWEEP = 8;
localparam int unsigned COLLISION_OFFSETS = 2 * COLLISION_SWEEP + 1;
localparam int unsigned COLLISION_ROUNDS = 3;
localparam longint COLLISION_SETUP_GAP = 200;
localparam int unsigned COLLISION_FILLERS = 2 * BUCKET_SLOTS;

typedef struct {
  int unsigned rule_id;
  bit          stash;
  int unsigned kind;
  bit          open;
  int unsigned pass;
  int          offset;
  longint      distance;
  longint      doorbell;
  longint      completion;
  int unsigned events;
  int unsigned early_events;
} collision_target_t;

collision_target_t    collision_targets  [$];
int unsigned          collision_watch    [$];
logic [AGE_ROW_W-1:0] collision_last     [$];
longint               collision_at       [int unsigned][$];
logic [AGE_ROW_W-1:0] collision_row      [int unsigned][$];
bit                   collision_watching = 1'b0;
inv_key_t             collision_keys     [int unsigned];
int unsigned          collision_banks    [int unsigned];
int unsigned          collision_pace;

longint               collision_latency  [2][COLLISION_KINDS];
int unsigned          collision_trials   [COLLISION_KINDS];
int unsigned          collision_host_first[COLLISION_KINDS];
int unsigned          collision_scan_first[COLLISION_KINDS];
int unsigned          collision_apart    [COLLISION_KINDS];
int unsigned          collision_unplaced [COLLISION_KINDS];
int unsigned          collision_early    [COLLISION_KINDS];
int unsigned          collision_late     [COLLISION_KINDS];
longint               collision_margin   [2][COLLISION_KINDS];
int unsigned          collision_skipped;
int unsigned          collision_due_events;
int unsigned          collision_tight;

// entry writes of the watched rules
always @(negedge clk) begin
  if (collision_watching) begin
    foreach (collision_watch[idx]) begin
      logic [AGE_ROW_W-1:0] row;
      row = u_dut.u_age.u_ram.g_flops.mem_q[collision_watch[idx]];
      if (row != collision_last[idx]) begin
        collision_at[collision_watch[idx]].push_back(cycle);
        collision_row[collision_watch[idx]].push_back(row);
        collision_last[idx] = row;
      end
    end
  end
end

function automatic inv_cmd_t collision_command(input int unsigned rule_id,
                                               input inv_opcode_e opcode,
                                               input int unsigned timeout);
  inv_cmd_t cmd;
  cmd = blank_cmd(opcode);
  cmd.bank = BANK_W'(collision_banks[rule_id]);
  cmd.key = collision_keys[rule_id];
  cmd.rule_id = RULE_ID_W'(rule_id);
  cmd.prio = 16'd40;
  cmd.action = forward_action(4);
  cmd.timeout = TIMEOUT_W'(timeout);
  return cmd;
endfunction

function automatic string collision_kind_name(input int unsigned kind);
  case (kind)
    0: return "EXACT_MODIFY to timeout 1";
    1: return "EXACT_INSERT with timeout 1";
    2: return "EXACT_DELETE before its rule is due";
    default: return "EXACT_DELETE of a due rule";
  endcase
endfunction

// events to the open trial of their rule
function automatic void collision_take(const ref inv_evt_t events[$], input bit early);
  foreach (events[idx]) begin
    int target;
    target = -1;
    foreach (collision_targets[pick]) begin
      if (events[idx].rule_id == RULE_ID_W'(collision_targets[pick].rule_id)) target = pick;
    end
    check(target >= 0 && events[idx].kind == EVT_EXPIRY && events[idx].info == 0, $sformatf(
          "event kind %0d of rule %0d info %h, not an expiry of a target rule",
          events[idx].kind, events[idx].rule_id, events[idx].info));
    if (target < 0) continue;
    check(collision_targets[target].open, $sformatf(
          "expiry event of rule %0d outside its trials", events[idx].rule_id));
    collision_targets[target].events++;
    if (early) collision_targets[target].early_events++;
  end
endfunction

// Place the entry write of the trial command against the scan write of
// its rule, both between the scan writes of the neighbours in the trial
// pass. Every write falls on a slot of the same parity, two cycles apart.
// The scan write of R is not seen where the entry is inactive before and
// after it: after a delete written first, and before an insert written
// second. It is then taken from the one free slot left between the
// command and a neighbour.
function automatic void collision_place(input int target);
  collision_target_t trial;
  int unsigned below;
  int unsigned above;
  longint written;
  longint visited;
  longint low;
  longint high;
  string placement;
  longint posted;
  trial = collision_targets[target];
  below = trial.rule_id - 1;
  above = trial.rule_id + 1;
  check(collision_at[below].size() > trial.pass && collision_at[above].size() > trial.pass,
        $sformatf("rule %0d: neighbours not visited in pass %0d", trial.rule_id, trial.pass));
  if (collision_at[below].size() <= trial.pass || collision_at[above].size() <= trial.pass) begin
    collision_unplaced[trial.kind]++;
    return;
  end
  low = collision_at[below][trial.pass];
  high = collision_at[above][trial.pass];

  // command write, then the scan write between the neighbours
  written = -1;
  for (int idx = 0; idx < collision_at[trial.rule_id].size(); idx++) begin
    logic [AGE_ROW_W-1:0] row;
    longint at;
    row = collision_row[trial.rule_id][idx];
    at = collision_at[trial.rule_id][idx];
    if (written < 0 && at > trial.doorbell) begin
      if (trial.kind <= 1 && row == {2'b10, TIMEOUT_W'(1), TIMEOUT_W'(0)}) written = at;
      if (trial.kind >= 2 && !row[AGE_ROW_W-1]) written = at;
    end
  end
  check(written >= 0, $sformatf("rule %0d: entry write of %s rung at %0d not seen",
                                trial.rule_id, collision_kind_name(trial.kind), trial.doorbell));
  if (written < 0) begin
    collision_unplaced[trial.kind]++;
    return;
  end
  visited = -1;
  for (int idx = 0; idx < collision_at[trial.rule_id].size(); idx++) begin
    longint at;
    at = collision_at[trial.rule_id][idx];
    if (at > low && at < high && at != written) visited = at;
  end
  if (visited < 0 && trial.kind >= 2 && written > low && high - written == 4) begin
    visited = written + 2;
  end
  if (visited < 0 && trial.kind == 1 && written < high && written - low == 4) begin
    visited = written - 2;
  end

  collision_latency[trial.stash][trial.kind] = written - trial.doorbell;
  if (written > low) begin
    collision_targets[target].distance = low + 2 -
        collision_at[trial.rule_id-collision_pace][trial.pass];
  end
  // only the cpl cause is enabled, so irq_o rises with the completion
  posted = first_after(irq_rises, trial.doorbell);
  if (posted >= 0 && posted - written < collision_margin[trial.stash][trial.kind]) begin
    collision_margin[trial.stash][trial.kind] = posted - written;
  end

  if (visited >= 0 && visited - written == 2) begin
    collision_host_first[trial.kind]++;
    placement = "command, then the visit";
  end else if (visited >= 0 && written - visited == 2) begin
    collision_scan_first[trial.kind]++;
    placement = "visit, then the command";
  end else if (visited >= 0 || written < low || written > high) begin
    collision_apart[trial.kind]++;
    placement = "apart";
  end else begin
    collision_unplaced[trial.kind]++;
    placement = "unplaced";
  end
  note($sformatf(
       {"rule %0d %s%s, offset %0d: entry written %0d cycles after the doorbell, visit %0d ",
        "after, neighbours %0d and %0d after, irq_o %0d after, %s, %0d events (%0d at once)"},
       trial.rule_id, collision_kind_name(trial.kind), trial.stash ? " in the stash" : "",
       trial.offset, written - trial.doorbell,
       (visited >= 0) ? visited - trial.doorbell : -1, low - trial.doorbell,
       high - trial.doorbell, posted - trial.doorbell, placement, trial.events,
       trial.early_events));
endfunction

// A delete of a due rule with STATUS read back to back: an expiry event of
// the rule must be in the queue in every snapshot that shows the completion.
task automatic collision_due_delete(input int target, input inv_cmd_t cmd, input longint ring,
                                    output inv_cmd_rec rec);
  inv_evt_t events[$];
  longint seen[$];
  int unsigned levels[$];
  int first_cpl;
  int first_evt;
  int place;
  u_host.poll_enable = 1'b0;
  rec = u_host.queue_command(cmd, 1'b1);
  rec.ring_at = ring;
  status_snapshots(ring + 120, 4, ring + 4000, levels, first_cpl);
  u_host.poll_enable = 1'b1;
  u_host.wait_done(rec, 20000);
  repeat (16) @(posedge clk);
  read_events(events, seen);
  place = event_place(events, collision_targets[target].rule_id);
  collision_take(events, 1'b1);
  if (place >= 0) begin
    // nothing is popped during the snapshots, so the event is in the queue
    // once the level passes its place
    first_evt = first_level_above(levels, place);
    check(first_cpl >= 0 && first_evt >= 0 && first_evt <= first_cpl, $sformatf(
          {"rule %0d deleted at offset %0d from its visit: its event was queued after the ",
           "completion (snapshot %0d of the completion, %0d of the event)"},
          collision_targets[target].rule_id, collision_targets[target].offset, first_cpl,
          first_evt));
    collision_due_events++;
    if (first_evt == first_cpl) collision_tight++;
  end
endtask

task automatic collision_trial(input int target, input int unsigned pass, input int offset,
                               input longint ring);
  inv_cmd_rec rec;
  inv_cmd_t cmd;
  int unsigned rule_id;
  int unsigned kind;
  rule_id = collision_targets[target].rule_id;
  kind = collision_targets[target].kind;
  case (kind)
    0: cmd = collision_command(rule_id, CMD_EXACT_MODIFY, 1);
    1: cmd = collision_command(rule_id, CMD_EXACT_INSERT, 1);
    default: cmd = collision_command(rule_id, CMD_EXACT_DELETE, 0);
  endcase
  collision_targets[target].open = 1'b1;
  collision_targets[target].pass = pass;
  collision_targets[target].offset = offset;
  collision_targets[target].events = 0;
  collision_targets[target].early_events = 0;
  collision_trials[kind]++;
  if (kind == 3) begin
    collision_due_delete(target, cmd, ring, rec);
  end else begin
    inv_evt_t events[$];
    longint seen[$];
    rec = u_host.queue_command(cmd, 1'b1);
    rec.ring_at = ring;
    u_host.wait_done(rec, 20000);
    repeat (24) @(posedge clk);
    read_events(events, seen);
    collision_take(events, 1'b1);
  end
  check(rec.done && rec.status == ST_OK, $sformatf("rule %0d %s: %s", rule_id,
                                                   collision_kind_name(kind),
                                                   rec.done ? rec.status.name() : "no completion"));
  collision_targets[target].doorbell = rec.doorbell_cycle;
  collision_targets[target].completion = rec.done_cycle;
endtask

// After the visit that follows the trial pass: the outcome, then the
// command that sets the rule up for its next trial.
task automatic collision_close(input int target);
  inv_evt_t events[$];
  longint seen[$];
  collision_target_t trial;
  inv_cmd_t cmd;
  int unsigned rule_id;
  read_events(events, seen);
  collision_take(events, 1'b0);
  trial = collision_targets[target];
  rule_id = trial.rule_id;
  check(collision_at[rule_id+1].size() > trial.pass + 1, $sformatf(
        "rule %0d: set up again before the visit after its trial", rule_id));
  case (trial.kind)
    0, 1: begin
      check(trial.events == 1, $sformatf(
            {"rule %0d %s rung at %0d (offset %0d): %0d expiry events by the second visit ",
             "after it, 1 expected"}, rule_id, collision_kind_name(trial.kind), trial.doorbell,
            trial.offset, trial.events));
      if (trial.early_events != 0) collision_early[trial.kind]++;
      else collision_late[trial.kind]++;
    end
    2: begin
      check(trial.events == 0, $sformatf(
            {"rule %0d %s rung at %0d (offset %0d), completion read at %0d: %0d expiry ",
             "events, none expected"}, rule_id, collision_kind_name(trial.kind),
            trial.doorbell, trial.offset, trial.completion, trial.events));
    end
    default: begin
      check(trial.events <= 1, $sformatf(
            "rule %0d %s rung at %0d: %0d expiry events, at most 1 expected", rule_id,
            collision_kind_name(trial.kind), trial.doorbell, trial.events));
    end
  endcase
  collision_place(target);

  case (trial.kind)
    0: cmd = collision_command(rule_id, CMD_EXACT_DELETE, 0);
    1: cmd = collision_command(rule_id, CMD_EXACT_MODIFY, 2);
    2: cmd = collision_command(rule_id, CMD_EXACT_INSERT, 1);
    default: cmd = collision_command(rule_id, CMD_EXACT_INSERT, 0);
  endcase
  u_host.expect_status(cmd, ST_OK, $sformatf("rule %0d set up after its trial", rule_id));
  collision_targets[target].open = 1'b0;
  collision_targets[target].kind = (trial.kind + 1) % COLLISION_KINDS;
endtask

task automatic test_spec_age_collision();
  int unsigned count;
  int unsigned spacing;
  int unsigned passes;
  logic [31:0] hash;
  inv_key_t common_key;
  start_up();
  watch_reserve(3);
  for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
    set_profile(bank, '1, 128, 128, 32'h5A11_0000 + bank);
  end
  set_profile(FULL_BANK, '1, 128, 128, FULL_SEED);
  hash = rng.next();
  common_key = random_key();
  count = RULE_IDS / 264;
  if (count > 16) count = 16;
  if (count < 4) count = 4;
  spacing = RULE_IDS / count;
  collision_pace = (3 * spacing / 4 < 200) ? 3 * spacing / 4 : 200;

  // the buckets of one hash in bank 0, filled at the top of the rule IDs
  for (int idx = 0; idx < int'(COLLISION_FILLERS); idx++) begin
    int unsigned rule_id;
    inv_key_t base;
    rule_id = RULE_IDS - 1 - idx;
    base = common_key;
    base.ip_src = ipv4_mapped(32'(rule_id));
    collision_keys[rule_id] = key_with_hash(base, hash);
    collision_banks[rule_id] = FULL_BANK;
    u_host.expect_status(collision_command(rule_id, CMD_EXACT_INSERT, 0), ST_OK,
                         $sformatf("rule %0d install", rule_id));
  end

  // targets with their neighbours and pacers, all idle with timeout 0
  for (int idx = 0; idx < int'(count); idx++) begin
    collision_target_t target;
    target.rule_id = (idx + 1) * spacing - 32;
    target.stash = idx % 2;
    target.kind = 0;
    target.open = 1'b0;
    collision_targets.push_back(target);
    for (int member = -1; member <= 2; member++) begin
      int unsigned rule_id;
      inv_key_t base;
      rule_id = (member == 2) ? target.rule_id - collision_pace : target.rule_id + member;
      base = common_key;
      base.ip_src = ipv4_mapped(32'(rule_id));
      if (member == 0 && target.stash) begin
        collision_keys[rule_id] = key_with_hash(base, hash);
        collision_banks[rule_id] = FULL_BANK;
      end else begin
        collision_keys[rule_id] = base;
        collision_banks[rule_id] = rule_id % NUM_BANKS;
      end
      u_host.expect_status(collision_command(rule_id, CMD_EXACT_INSERT, 0), ST_OK,
                           $sformatf("rule %0d install", rule_id));
      collision_watch.push_back(rule_id);
    end
  end

  // The stash is full once the stash targets and the keys below are in,
  // so a further key of the hash must come back FULL. The model allows
  // FULL only near the occupancy of section 4.1, so it is told to here.
  begin
    inv_cmd_t cmd;
    int unsigned extra;
    int unsigned full_percent;
    full_percent = model.full_percent;
    model.full_percent = 0;
    extra = STASH_SLOTS - (count / 2);
    for (int idx = 0; idx <= int'(extra); idx++) begin
      inv_key_t base;
      base = common_key;
      base.ip_src = ipv4_mapped(32'hFFFF_0000 + 32'(idx));
      cmd = blank_cmd(CMD_EXACT_INSERT);
      cmd.bank = BANK_W'(FULL_BANK);
      cmd.key = key_with_hash(base, hash);
      cmd.rule_id = RULE_ID_W'(RULE_IDS - 1 - COLLISION_FILLERS - idx);
      cmd.prio = 16'd40;
      cmd.action = forward_action(4);
      u_host.expect_status(cmd, (idx < int'(extra)) ? ST_OK : ST_FULL, $sformatf(
                           "insert %0d of the hash behind %0d stash targets", idx, count / 2));
    end
    model.full_percent = full_percent;
    for (int idx = 0; idx < int'(extra); idx++) begin
      inv_key_t base;
      base = common_key;
      base.ip_src = ipv4_mapped(32'hFFFF_0000 + 32'(idx));
      cmd = blank_cmd(CMD_EXACT_DELETE);
      cmd.bank = BANK_W'(FULL_BANK);
      cmd.key = key_with_hash(base, hash);
      u_host.expect_status(cmd, ST_OK, $sformatf("delete %0d of the hash", idx));
    end
  end
  u_host.wait_all(20000);
  repeat (8) @(negedge clk);
  foreach (collision_watch[idx]) begin
    collision_last.push_back(u_dut.u_age.u_ram.g_flops.mem_q[collision_watch[idx]]);
  end
  for (int kind = 0; kind < int'(COLLISION_KINDS); kind++) begin
    for (int stash = 0; stash < 2; stash++) begin
      collision_latency[stash][kind] = 20;
      collision_margin[stash][kind] = 1 << 30;
    end
  end
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_CPL);
  collision_watching = 1'b1;
  u_host.reg_write(REG_AGE_TICK, 1);

  // trials in even passes, set-ups in odd ones
  passes = 2 + 2 * ((COLLISION_KINDS * COLLISION_OFFSETS * COLLISION_ROUNDS + count - 1) / count);
  for (int unsigned pass = 2; pass < passes; pass++) begin
    for (int target = 0; target < int'(count); target++) begin
      int unsigned pacer;
      int unsigned below;
      int unsigned above;
      longint start;
      pacer = collision_targets[target].rule_id - collision_pace;
      below = collision_targets[target].rule_id - 1;
      above = collision_targets[target].rule_id + 1;
      start = cycle;
      if (pass % 2 == 0) begin
        int unsigned kind;
        int offset;
        longint visit;
        longint ring;
        while (collision_at[pacer].size() <= pass && cycle - start < 2 * PASS_BOUND) begin
          @(posedge clk);
        end
        check(collision_at[pacer].size() > pass, $sformatf(
              "pacer rule %0d: %0d visits by cycle %0d, %0d expected", pacer,
              collision_at[pacer].size(), cycle, pass + 1));
        if (collision_at[pacer].size() <= pass) return;
        kind = collision_targets[target].kind;
        offset = int'(collision_trials[kind] % COLLISION_OFFSETS) - int'(COLLISION_SWEEP);
        if (pass == 2) begin
          collision_targets[target].distance = collision_at[below][1] + 2 -
              collision_at[pacer][1];
        end
        visit = collision_at[pacer][pass] + collision_targets[target].distance;
        ring = visit - collision_latency[collision_targets[target].stash][kind] + offset;
        if (cycle + 50 > ring || collision_at[below].size() > pass) begin
          collision_skipped++;
          continue;
        end
        collision_trial(target, pass, offset, ring);
      end else if (collision_targets[target].open) begin
        while (collision_at[above].size() <= pass && cycle - start < 2 * PASS_BOUND) begin
          @(posedge clk);
        end
        repeat (COLLISION_SETUP_GAP) @(posedge clk);
        collision_close(target);
      end
    end
  end

  // no event of any target after its last set-up
  u_host.reg_write(REG_AGE_TICK, 0);
  repeat (PASS_BOUND) @(posedge clk);
  begin
    inv_evt_t events[$];
    longint seen[$];
    read_events(events, seen);
    collision_take(events, 1'b0);
  end
  collision_watching = 1'b0;

  for (int kind = 0; kind < int'(COLLISION_KINDS); kind++) begin
    note($sformatf(
         {"%s: %0d trials, command and visit in consecutive slots %0d times, visit and ",
          "command %0d, apart %0d, unplaced %0d, entry written %0d (stash %0d) cycles after ",
          "the doorbell, irq_o rose at least %0d (stash %0d) cycles after the entry write"},
         collision_kind_name(kind), collision_trials[kind], collision_host_first[kind],
         collision_scan_first[kind], collision_apart[kind], collision_unplaced[kind],
         collision_latency[0][kind], collision_latency[1][kind], collision_margin[0][kind],
         collision_margin[1][kind]));
  end
  for (int kind = 0; kind < 2; kind++) begin
    note($sformatf("%s: event at the visit of the trial %0d times, at the next visit %0d times",
                   collision_kind_name(kind), collision_early[kind], collision_late[kind]));
  end
  note($sformatf(
       {"due deletes: %0d with an event, %0d of them first seen with the completion, ",
        "%0d trials skipped"}, collision_due_events, collision_tight, collision_skipped));

  // the races aimed at must have happened
  for (int kind = 0; kind < int'(COLLISION_KINDS); kind++) begin
    check(collision_host_first[kind] != 0 && collision_scan_first[kind] != 0, $sformatf(
          {"%s: command and visit of its rule in consecutive slots %0d times in that order, ",
           "%0d in the other"}, collision_kind_name(kind), collision_host_first[kind],
          collision_scan_first[kind]));
  end
  for (int kind = 0; kind < 2; kind++) begin
    check(collision_early[kind] != 0 && collision_late[kind] != 0, $sformatf(
          "%s: the event came at the visit of the trial %0d times and at the next visit %0d times",
          collision_kind_name(kind), collision_early[kind], collision_late[kind]));
  end
  check(collision_due_events != 0 && collision_due_events < collision_trials[3], $sformatf(
        "due deletes: %0d of %0d with an event", collision_due_events, collision_trials[3]));
  check(collision_skipped <= passes, $sformatf("%0d trials skipped", collision_skipped));
endtask

// =============================================================================
// spec_refused_insert
// =============================================================================
// Inserts refused with EXISTS and FULL carry an idle timeout while passes run
// back to back. Ternary markers of timeouts 1 to 8, never hit, expire in
// their own pass, so the event order places every other event in its pass.
// Three victims of timeout 5, hit before the first pass, must expire in pass
// 6: an exact rule in bank 1, and the first and last of sixteen keys of one
// hash that fill both buckets of the hash and the stash of bank 0. Each batch
// of refused commands names the victims' keys and rule IDs, the ID of a
// deleted rule whose counters are final and two IDs never used. The batch
// with timeout 1 runs after the event of marker 1 and the one with timeout
// 60 after that of marker 3. No refused ID may ever expire, and the victims
// must keep their priority, action and counters.
localparam int unsigned REFUSED_MARKERS = 8;
localparam int unsigned REFUSED_TIMEOUT = 5;
localparam int unsigned REFUSED_BANK = 1;
localparam int unsigned REFUSED_SAME_HASH = 2 * BUCKET_SLOTS + STASH_SLOTS;
localparam int unsigned REFUSED_VICTIMS = 4;
localparam int unsigned REFUSED_DELETED = 3;

typedef struct {
  inv_key_t        key;
  int unsigned     rule_id;
  int unsigned     prio;
  inv_action_t     action;
  longint unsigned packets;
  longint unsigned bytes;
  string           name;
} refused_victim_t;

refused_victim_t refused_victims[REFUSED_VICTIMS];

task automatic refused_insert(input inv_cmd_t base, input int unsigned bank, input inv_key_t value,
                              input int unsigned rule_id, input inv_status_e status,
                              input string what);
  inv_cmd_t cmd;
  cmd = base;
  cmd.bank = BANK_W'(bank);
  cmd.key = value;
  cmd.rule_id = RULE_ID_W'(rule_id);
  u_host.expect_status(cmd, status, $sformatf("%s, timeout %0d", what, cmd.timeout), 1'b1);
endtask

task automatic refused_batch(input inv_key_t full_key, input int unsigned fresh[2],
                             input int unsigned timeout);
  inv_cmd_t cmd;
  int unsigned full_percent;
  cmd = blank_cmd(CMD_EXACT_INSERT);
  cmd.prio = 16'd900;
  cmd.action = forward_action(12);
  cmd.action.set_dscp = 1'b1;
  cmd.action.dscp = 6'h2A;
  cmd.timeout = TIMEOUT_W'(timeout);

  // keys in the tables
  refused_insert(cmd, REFUSED_BANK, refused_victims[0].key, fresh[0], ST_EXISTS,
                 "insert of the exact victim's key under an unused rule ID");
  refused_insert(cmd, REFUSED_BANK, refused_victims[0].key, refused_victims[0].rule_id, ST_EXISTS,
                 "insert of the exact victim's key and rule ID");
  refused_insert(cmd, REFUSED_BANK, refused_victims[0].key,
                 refused_victims[REFUSED_DELETED].rule_id, ST_EXISTS,
                 "insert of the exact victim's key with the deleted rule's ID");
  refused_insert(cmd, FULL_BANK, refused_victims[1].key, refused_victims[1].rule_id, ST_EXISTS,
                 "insert of the first same-hash victim's key and rule ID");
  refused_insert(cmd, FULL_BANK, refused_victims[2].key, refused_victims[0].rule_id, ST_EXISTS,
                 "insert of the last same-hash victim's key with the exact victim's ID");

  // a new key of the full hash; the model allows FULL only near the
  // occupancy of section 4.1, so it is told to here
  full_percent = model.full_percent;
  model.full_percent = 0;
  refused_insert(cmd, FULL_BANK, full_key, fresh[1], ST_FULL,
                 "insert into the full buckets under an unused rule ID");
  for (int idx = 0; idx < int'(REFUSED_VICTIMS); idx++) begin
    refused_insert(cmd, FULL_BANK, full_key, refused_victims[idx].rule_id, ST_FULL,
                   $sformatf("insert into the full buckets with the ID of the %s",
                             refused_victims[idx].name));
  end
  model.full_percent = full_percent;
endtask

task automatic refused_victim_install(input int unsigned index, input inv_key_t value,
                                     input int unsigned bank, input int unsigned rule_id,
                                     input int unsigned prio, input int unsigned timeout,
                                     input string name);
  inv_cmd_rec rec;
  refused_victims[index].key = value;
  refused_victims[index].rule_id = rule_id;
  refused_victims[index].prio = prio;
  refused_victims[index].action = forward_action(20 + index);
  refused_victims[index].action.set_l4_dst = 1'b1;
  refused_victims[index].action.l4_dst = 16'(rule_id);
  refused_victims[index].name = name;
  exact_cmd(CMD_EXACT_INSERT, bank, value, rule_id, prio, refused_victims[index].action, timeout,
            rec);
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_OK, $sformatf("%s install: %s", name, rec.status.name()));
endtask

task automatic test_spec_refused_insert();
  int unsigned markers[$];
  int unsigned fresh[2];
  int unsigned hits[REFUSED_VICTIMS];
  longint unsigned new_bytes[REFUSED_VICTIMS];
  inv_key_t full_key;
  inv_key_t same_hash[$];
  logic [31:0] target;
  inv_evt_t events[$];
  longint seen[$];
  inv_cmd_rec rec;
  bit batch_done[2];
  int last;
  longint start;
  start_up();
  watch_reserve(3);
  for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
    set_profile(bank, '1, 128, 128, (bank == FULL_BANK) ? FULL_SEED : 32'h7EF0_0000 + bank);
  end

  // both buckets and the stash of one hash, the first and last keys armed
  target = rng.next();
  for (int idx = 0; idx < int'(REFUSED_SAME_HASH); idx++) begin
    same_hash.push_back(key_with_hash(fill_key(), target));
    if (idx == 0 || idx == REFUSED_SAME_HASH - 1) begin
      refused_victim_install((idx == 0) ? 1 : 2, same_hash[idx], FULL_BANK, alloc_rule(), 200 + idx,
                             REFUSED_TIMEOUT, (idx == 0) ? "first same-hash victim" :
                                              "last same-hash victim");
    end else begin
      exact_cmd(CMD_EXACT_INSERT, FULL_BANK, same_hash[idx], alloc_rule(), 200 + idx,
                forward_action(idx), 0, rec);
      u_host.wait_done(rec, 20000);
      check(rec.status == ST_OK, $sformatf("same-hash key %0d: %s", idx, rec.status.name()));
    end
  end
  full_key = key_with_hash(fill_key(), target);

  // the exact victim and the rule to delete, all victims hit
  refused_victim_install(0, fill_key(), REFUSED_BANK, alloc_rule(), 300, REFUSED_TIMEOUT,
                         "exact victim");
  refused_victim_install(REFUSED_DELETED, fill_key(), REFUSED_BANK, alloc_rule(), 310, 1,
                         "deleted rule");
  for (int idx = 0; idx < int'(REFUSED_VICTIMS); idx++) begin
    refused_victims[idx].packets = idx + 1;
    refused_victims[idx].bytes = 0;
    for (int copy = 0; copy <= idx; copy++) begin
      offer_key(refused_victims[idx].key, 100 + 7 * copy);
      refused_victims[idx].bytes += 100 + 7 * copy;
    end
  end
  settle();
  exact_cmd(CMD_EXACT_DELETE, REFUSED_BANK, refused_victims[REFUSED_DELETED].key, 0, 0, '0, 0, rec);
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_OK, $sformatf("delete: %s", rec.status.name()));
  for (int idx = 0; idx < int'(REFUSED_VICTIMS); idx++) begin
    stats_read(refused_victims[idx].rule_id, 1'b0, rec);
    check(rec.status == ST_OK && rec.data0 == refused_victims[idx].packets &&
              rec.data1 == refused_victims[idx].bytes, $sformatf(
          "%s counters %0d packets %0d bytes before the refused inserts, %0d and %0d sent",
          refused_victims[idx].name, rec.data0, rec.data1, refused_victims[idx].packets,
          refused_victims[idx].bytes));
  end
  fresh[0] = alloc_rule();
  fresh[1] = alloc_rule();

  // markers
  for (int timeout = 1; timeout <= int'(REFUSED_MARKERS); timeout++) begin
    markers.push_back(alloc_rule());
    tcam_cmd(CMD_TCAM_WRITE, timeout - 1, fill_key(), full_mask(), markers[$], 1,
             forward_action(1), timeout, 1'b0, 0, rec);
    u_host.wait_done(rec, 20000);
    check(rec.status == ST_OK, $sformatf("marker %0d: %s", timeout, rec.status.name()));
  end

  // passes back to back, with the two batches
  u_host.reg_write(REG_AGE_TICK, 1);
  start = cycle;
  batch_done = '{1'b0, 1'b0};
  while (event_place(events, markers[REFUSED_MARKERS-1]) < 0 &&
         cycle - start < (REFUSED_MARKERS + 1) * PASS_BOUND) begin
    repeat (EVENT_POLL) @(posedge clk);
    read_events(events, seen);
    if (!batch_done[0] && event_place(events, markers[0]) >= 0) begin
      refused_batch(full_key, fresh, 1);
      read_events(events, seen);
      check(event_place(events, markers[2]) < 0, "refused inserts of timeout 1 ran into pass 3");
      batch_done[0] = 1'b1;
    end
    if (!batch_done[1] && event_place(events, markers[2]) >= 0) begin
      refused_batch(full_key, fresh, 60);
      read_events(events, seen);
      check(event_place(events, markers[REFUSED_TIMEOUT-1]) < 0, $sformatf(
            "refused inserts of timeout 60 ran into pass %0d", REFUSED_TIMEOUT));
      batch_done[1] = 1'b1;
    end
  end
  u_host.reg_write(REG_AGE_TICK, 0);
  read_events(events, seen);
  check(batch_done[0] && batch_done[1] && event_place(events, markers[REFUSED_MARKERS-1]) >= 0,
        $sformatf("aging ran %0d cycles: batches %b%b, %0d events", cycle - start,
                  batch_done[1], batch_done[0], events.size()));
  note($sformatf("%0d passes in %0d cycles", REFUSED_MARKERS, cycle - start));

  // markers in their passes, victims in pass 6, and nothing else
  last = -1;
  foreach (markers[idx]) begin
    int at;
    at = event_place(events, markers[idx]);
    check(at > last && count_events(events, markers[idx]) == 1, $sformatf(
          "marker of timeout %0d: %0d events, at place %0d after %0d", idx + 1,
          count_events(events, markers[idx]), at, last));
    if (at >= 0) last = at;
  end
  for (int idx = 0; idx < int'(REFUSED_VICTIMS); idx++) begin
    int at;
    int low;
    int high;
    if (idx == REFUSED_DELETED) continue;
    at = event_place(events, refused_victims[idx].rule_id);
    low = event_place(events, markers[REFUSED_TIMEOUT-1]);
    high = event_place(events, markers[REFUSED_TIMEOUT+1]);
    check(count_events(events, refused_victims[idx].rule_id) == 1 && low >= 0 && at > low &&
              at < high, $sformatf(
          {"%s of timeout %0d, hit before the first pass: %0d events, at place %0d, markers of ",
           "passes %0d and %0d at %0d and %0d"}, refused_victims[idx].name, REFUSED_TIMEOUT,
          count_events(events, refused_victims[idx].rule_id), at, REFUSED_TIMEOUT,
          REFUSED_TIMEOUT + 2, low, high));
  end
  check(count_events(events, fresh[0]) == 0 && count_events(events, fresh[1]) == 0 &&
            count_events(events, refused_victims[REFUSED_DELETED].rule_id) == 0, $sformatf(
        "refused rule IDs expired: unused IDs %0d and %0d %0d and %0d times, deleted %0d %0d times",
        fresh[0], fresh[1], count_events(events, fresh[0]), count_events(events, fresh[1]),
        refused_victims[REFUSED_DELETED].rule_id,
        count_events(events, refused_victims[REFUSED_DELETED].rule_id)));
  check(events.size() == REFUSED_MARKERS + REFUSED_VICTIMS - 1, $sformatf(
        "%0d events, %0d expected", events.size(), REFUSED_MARKERS + REFUSED_VICTIMS - 1));

  // victims keep priority and action, the deleted rule and the refused key miss
  for (int idx = 0; idx < int'(REFUSED_VICTIMS); idx++) begin
    hits[idx] = (idx == REFUSED_DELETED) ? 0 : 2;
    new_bytes[idx] = 0;
    for (int copy = 0; copy < 2; copy++) begin
      offer_key(refused_victims[idx].key, 200 + 11 * copy);
      if (idx != REFUSED_DELETED) new_bytes[idx] += 200 + 11 * copy;
    end
  end
  for (int idx = 1; idx < int'(REFUSED_SAME_HASH) - 1; idx++) offer_key(same_hash[idx], 64);
  offer_key(full_key, 64);
  drain();
  for (int idx = 0; idx < u_keys.accepted.size() && idx < u_keys.results.size(); idx++) begin
    inv_key_item sent;
    inv_key_item seen_result;
    sent = u_keys.accepted[idx];
    seen_result = u_keys.results[idx];
    if (sent.key == full_key) begin
      check(!seen_result.hit, $sformatf("refused key of the full buckets hit rule %0d",
                                        seen_result.rule_id));
    end
    for (int pick = 0; pick < int'(REFUSED_VICTIMS); pick++) begin
      if (sent.key != refused_victims[pick].key) continue;
      if (pick == REFUSED_DELETED) begin
        check(!seen_result.hit, $sformatf("key of the deleted rule hit rule %0d",
                                          seen_result.rule_id));
      end else begin
        check(seen_result.hit &&
                  seen_result.rule_id == RULE_ID_W'(refused_victims[pick].rule_id) &&
                  seen_result.prio == PRIO_W'(refused_victims[pick].prio) &&
                  seen_result.action == refused_victims[pick].action, $sformatf(
              {"%s after the refused inserts: hit %0d rule %0d prio %0d action %h, rule %0d ",
               "prio %0d action %h expected"}, refused_victims[pick].name, seen_result.hit,
              seen_result.rule_id, seen_result.prio, seen_result.action,
              refused_victims[pick].rule_id, refused_victims[pick].prio,
              refused_victims[pick].action));
      end
    end
  end
  settle();

  // counters kept
  for (int idx = 0; idx < int'(REFUSED_VICTIMS); idx++) begin
    stats_read(refused_victims[idx].rule_id, 1'b0, rec);
    check(rec.status == ST_OK && rec.data0 == refused_victims[idx].packets + hits[idx] &&
              rec.data1 == refused_victims[idx].bytes + new_bytes[idx], $sformatf(
          {"%s counters %0d packets %0d bytes after the refused inserts and %0d hits, %0d and ",
           "%0d before"}, refused_victims[idx].name, rec.data0, rec.data1, hits[idx],
          refused_victims[idx].packets, refused_victims[idx].bytes));
  end
endtask

// =============================================================================
// spec_age_stop
// =============================================================================
// AGE_TICK is written 0 inside the first pass of a one-cycle tick, right
// after its first event. A pass takes at least 2 x RULE_IDS cycles, so the
// pass running at the write is the first. Ternary rules of timeout 1, never
// hit and spread over the rule IDs, must all expire because that pass ends
// normally, and the rules of timeout 2 beside them never, because no pass
// starts after the write. The check runs until two pass bounds after the
// tick was set.
localparam int unsigned STOP_RULES = 16;

task automatic test_spec_age_stop();
  int unsigned early_ids[$];
  int unsigned late_ids[$];
  inv_evt_t events[$];
  longint seen[$];
  inv_cmd_rec rec;
  logic [1:0] resp;
  logic [31:0] status;
  longint accepted;
  longint started;
  longint stopped;
  int unsigned offered_before;
  start_up();
  watch_reserve(3);
  for (int idx = 0; idx < int'(STOP_RULES); idx++) begin
    int unsigned rule_id;
    rule_id = (2 * idx + 1) * (RULE_IDS / (2 * STOP_RULES));
    early_ids.push_back(rule_id);
    late_ids.push_back(rule_id + 1);
    tcam_cmd(CMD_TCAM_WRITE, 2 * idx, fill_key(), full_mask(), rule_id, 1, forward_action(1), 1,
             1'b0, 0, rec);
    tcam_cmd(CMD_TCAM_WRITE, 2 * idx + 1, fill_key(), full_mask(), rule_id + 1, 1,
             forward_action(1), 2, 1'b0, 0, rec);
  end
  u_host.wait_all(20000);

  // tick of one cycle, then 0 once the first pass has shown an event
  u_host.u_master.write_timed(REG_AGE_TICK, 32'h1, resp, accepted, started);
  check(resp == 2'b00, $sformatf("write of AGE_TICK: response %0d", resp));
  while (events.size() == 0 && cycle < started + 2 * RULE_IDS) begin
    read_events(events, seen);
    repeat (4) @(posedge clk);
  end
  u_host.u_master.write_timed(REG_AGE_TICK, 32'h0, resp, accepted, stopped);
  check(resp == 2'b00, $sformatf("write of 0 to AGE_TICK: response %0d", resp));
  u_host.reg_read(REG_STATUS, status);
  offered_before = events.size() + status[STATUS_EVT_LEVEL+:5];
  check(events.size() != 0 && stopped + 16 < started + 2 * RULE_IDS, $sformatf(
        {"AGE_TICK written 0 %0d cycles after the tick was set, %0d events before, inside the ",
         "first pass expected"}, stopped - started, events.size()));

  // the first pass ends within P of its tick, and a second would end within P of its start
  while (cycle < started + 2 * PASS_BOUND + 4 * EVENT_POLL) begin
    repeat (EVENT_POLL) @(posedge clk);
    read_events(events, seen);
  end
  foreach (early_ids[idx]) begin
    check(count_events(events, early_ids[idx]) == 1, $sformatf(
          "rule %0d of timeout 1: %0d events, 1 expected from the pass running at the stop",
          early_ids[idx], count_events(events, early_ids[idx])));
  end
  foreach (late_ids[idx]) begin
    check(count_events(events, late_ids[idx]) == 0, $sformatf(
          "rule %0d of timeout 2: %0d events with AGE_TICK 0 since the first pass",
          late_ids[idx], count_events(events, late_ids[idx])));
  end
  check(events.size() == STOP_RULES, $sformatf("%0d events, %0d expected", events.size(),
                                              STOP_RULES));
  check(offered_before < STOP_RULES, $sformatf(
        "all %0d events offered before the write of 0, so the pass was not seen to go on",
        offered_before));
  reg_check(REG_AGE_TICK, 32'h0, "AGE_TICK after the write of 0");
  reg_check(REG_EVT_DROPS, 32'h0, "EVT_DROPS");
  note($sformatf({"AGE_TICK written 0 %0d cycles after the tick of 1 was set, %0d of %0d events ",
                  "offered after"}, stopped - started, STOP_RULES - offered_before, STOP_RULES));
endtask
