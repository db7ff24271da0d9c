// =============================================================================
// tb_fce_lookup_spec.svh : specification trace tests
// =============================================================================

// =============================================================================
// Shared helpers
// =============================================================================
localparam int unsigned STATS_ROW_W = 2 * 64 + 1;
localparam int unsigned AGE_ROW_W = 2 + 2 * TIMEOUT_W;
localparam int unsigned IDLE_MAX = (1 << TIMEOUT_W) - 1;
localparam int unsigned INSERT_BOUND = 500;

// irq_o falls, next to the rises the testbench keeps
longint irq_falls[$];
logic   irq_before = 1'b0;

always @(posedge clk) begin
  if (!irq && irq_before) irq_falls.push_back(cycle);
  irq_before = irq;
end

function automatic longint first_after(const ref longint times[$], input longint from);
  foreach (times[idx]) if (times[idx] >= from) return times[idx];
  return -1;
endfunction

// A command rung and answered outside the host model, for rules whose
// counters were preloaded. The poller must have nothing to take.
task automatic raw_command(input logic [31:0] ctrl, input int unsigned rule_id,
                           output logic [31:0] head, output logic [63:0] data0,
                           output logic [63:0] data1);
  logic [31:0] low;
  logic [31:0] high;
  longint start;
  u_host.wait_all(20000);
  u_host.poll_enable = 1'b0;
  repeat (16) @(posedge clk);
  u_host.reg_write(REG_CMD_RULE, 32'(rule_id));
  u_host.reg_write(REG_CMD_CTRL, ctrl);
  u_host.reg_write(REG_DOORBELL, 32'h1);
  start = cycle;
  do u_host.reg_read(REG_CPL_HEAD, head); while (!head[0] && cycle - start < 4000);
  u_host.reg_read(REG_CPL_DATA0_L, low);
  u_host.reg_read(REG_CPL_DATA0_H, high);
  data0 = {high, low};
  u_host.reg_read(REG_CPL_DATA1_L, low);
  u_host.reg_read(REG_CPL_DATA1_H, high);
  data1 = {high, low};
  u_host.reg_write(REG_CPL_POP, 32'h1);
  u_host.staged.delete();
  u_host.poll_enable = 1'b1;
endtask

task automatic raw_stats_read(input int unsigned rule_id, input bit clear,
                              input logic [63:0] packets, input logic [63:0] bytes,
                              input string what);
  logic [31:0] head;
  logic [31:0] ctrl;
  logic [63:0] data0;
  logic [63:0] data1;
  ctrl = {16'hC0DE, 8'h00, clear, 3'b000, 4'(CMD_STATS_READ)};
  raw_command(ctrl, rule_id, head, data0, data1);
  check(head == {16'hC0DE, 4'h0, 4'(ST_OK), 4'(CMD_STATS_READ), 4'h1} && data0 == packets &&
            data1 == bytes, $sformatf(
        "%s: STATS_READ of rule %0d: CPL_HEAD %h, %h packets %h bytes, %h and %h expected",
        what, rule_id, head, data0, data1, packets, bytes));
endtask

// -----------------------------------------------------------------------------
// Preloads by hierarchical name
// -----------------------------------------------------------------------------
// Counts that simulation cannot reach are written straight into the port
// counter registers, the refusal counters, the rule counter memory of each
// lane ({packets, bytes, hit} per rule ID) and the aging memory ({active,
// reported, timeout, idle} per rule ID). The writes fall between two edges
// while nothing else touches the entry, and real keys, doorbells and visits
// then count across the wrap or saturation.
task automatic preload_port_counter(input int unsigned index, input logic [31:0] value);
  @(negedge clk);
  u_dut.u_ctrl.u_counters.count_q[0][index] = value;
endtask

task automatic preload_refusals(input bit events, input logic [31:0] value);
  @(negedge clk);
  if (events) u_dut.u_ctrl.u_regs.evt_drops_q = value;
  else u_dut.u_ctrl.u_regs.db_refused_q = value;
endtask

task automatic preload_lane(input int unsigned lane, input int unsigned rule_id,
                            input logic [63:0] packets, input logic [63:0] bytes);
  logic [STATS_ROW_W-1:0] row;
  @(negedge clk);
  if (lane == 0) begin
    row = u_dut.u_stats.g_lane[0].u_ram.g_flops.mem_q[rule_id];
    u_dut.u_stats.g_lane[0].u_ram.g_flops.mem_q[rule_id] = {packets, bytes, row[0]};
  end else begin
    row = u_dut.u_stats.g_lane[1].u_ram.g_flops.mem_q[rule_id];
    u_dut.u_stats.g_lane[1].u_ram.g_flops.mem_q[rule_id] = {packets, bytes, row[0]};
  end
endtask

// the idle count of an armed rule; the entry must hold the rule as armed
// by its insert, which checks the layout taken for the preload
task automatic preload_idle(input int unsigned rule_id, input int unsigned timeout,
                            input logic [TIMEOUT_W-1:0] idle);
  logic [AGE_ROW_W-1:0] row;
  @(negedge clk);
  row = u_dut.u_age.u_ram.g_flops.mem_q[rule_id];
  check(row == {2'b10, TIMEOUT_W'(timeout), TIMEOUT_W'(0)}, $sformatf(
        "aging entry of rule %0d reads %h before the preload, armed with timeout %0d expected",
        rule_id, row, timeout));
  row[TIMEOUT_W-1:0] = idle;
  u_dut.u_age.u_ram.g_flops.mem_q[rule_id] = row;
endtask

// passes back to back until a control rule of timeout 1, re-armed at each
// report, has been reported a given number of times; other events are
// returned with the cycle their head was read
task automatic age_passes(input int unsigned rule_id, input int unsigned reports_wanted,
                          ref inv_evt_t others[$], ref longint others_seen[$]);
  inv_cmd_rec rec;
  inv_cmd_t cmd;
  inv_evt_t events[$];
  longint seen[$];
  int unsigned reports;
  longint start;
  tcam_cmd(CMD_TCAM_WRITE, free_slot(), '1, '1, rule_id, 1, forward_action(1), 1, 1'b0, 0,
           rec);
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_OK, $sformatf("control rule write: %s", rec.status.name()));
  cmd = rec.cmd;
  cmd.opcode = CMD_TCAM_MODIFY;
  u_host.reg_write(REG_AGE_TICK, 1);
  reports = 0;
  start = cycle;
  while (reports < reports_wanted && cycle - start < (reports_wanted + 1) * PASS_BOUND) begin
    repeat (EVENT_POLL) @(posedge clk);
    events.delete();
    seen.delete();
    read_events(events, seen);
    foreach (events[idx]) begin
      if (events[idx].rule_id == rule_id) begin
        reports++;
        if (reports < reports_wanted) begin
          u_host.run(cmd, rec);
          check(rec.status == ST_OK, $sformatf("control rule re-arm: %s", rec.status.name()));
        end
      end else begin
        others.push_back(events[idx]);
        others_seen.push_back(seen[idx]);
      end
    end
  end
  check(reports >= reports_wanted, $sformatf(
        "control rule reported %0d times in %0d cycles of back to back passes", reports,
        cycle - start));
  u_host.reg_write(REG_AGE_TICK, 0);
  cmd.opcode = CMD_TCAM_DELETE;
  u_host.run(cmd, rec);
endtask

function automatic int count_events(const ref inv_evt_t events[$], input int unsigned rule_id);
  int total;
  total = 0;
  foreach (events[idx]) begin
    if (events[idx].rule_id == RULE_ID_W'(rule_id) && events[idx].kind == EVT_EXPIRY &&
        events[idx].info == 0) begin
      total++;
    end
  end
  return total;
endfunction

// place of the first event of a rule, -1 when it has none
function automatic int event_place(const ref inv_evt_t events[$], input int unsigned rule_id);
  foreach (events[idx]) if (events[idx].rule_id == RULE_ID_W'(rule_id)) return idx;
  return -1;
endfunction

// =============================================================================
// spec_counter_wrap
// =============================================================================
// The port counters, the 64-bit rule counters, the idle count and
// EVT_DROPS, each preloaded near its limit and counted across it.
task automatic port_counter_wrap();
  logic [31:0] preload[4];
  logic [31:0] counts[NUM_COUNTERS];
  int unsigned needed;
  int unsigned misses;
  int unsigned added;
  int unsigned rejected;
  preload[C_FRAMES_IN] = 32'hFFFF_FFB0;
  preload[C_BYTES_IN] = 32'hFFF8_0000;
  preload[C_HITS] = 32'hFFFF_FFC0;
  preload[C_MISSES] = 32'hFFFF_FFF0;
  settle();
  for (int idx = 0; idx < 4; idx++) begin
    preload_port_counter(idx, preload[idx]);
    exp_low[idx] += longint'(preload[idx]);
    exp_high[idx] += longint'(preload[idx]);
  end
  for (int idx = 0; idx < 4; idx++) begin
    reg_check(REG_CNT_BASE + ADDR_W'(4 * idx), preload[idx], $sformatf(
              "%s after its preload", counter_name(idx)));
  end

  // keys past every wrap; the settle compares modulo 2^32
  install_rules(2 * NUM_BANKS + 2, 40);
  offer_keys(300, 30);

  // A ternary rule with a sparse random mask can take every key of the
  // small random universe, so keys that the model says miss are added until
  // MISSES must cross its wrap.
  needed = 33'h1_0000_0000 - preload[C_MISSES];
  misses = 0;
  foreach (u_keys.accepted[idx]) begin
    if (model.lookup(u_keys.accepted[idx].key, model.version) == null) misses++;
  end
  foreach (u_keys.pending[idx]) begin
    if (model.lookup(u_keys.pending[idx].key, model.version) == null) misses++;
  end
  added = 0;
  rejected = 0;
  while (misses + added < needed) begin
    inv_key_t value;
    value = stim.wide_key();
    if (model.lookup(value, model.version) != null) begin
      rejected++;
      continue;
    end
    offer_key(value, 60 + rng.below(9000));
    added++;
  end
  note($sformatf("%0d of the offered keys miss, %0d more added, %0d key draws rejected",
                 misses, added, rejected));
  settle();
  u_host.read_counters(0, counts);
  for (int idx = 0; idx < 4; idx++) begin
    check(counts[idx] < preload[idx], $sformatf(
          "%s reads %h after keys from its preload %h, wrapped value expected", counter_name(idx),
          counts[idx], preload[idx]));
  end
endtask

task automatic rule_counter_wrap();
  rule_t rule;
  inv_cmd_rec rec;
  logic [63:0] packets;
  logic [63:0] bytes;
  int unsigned hits;
  // the top priority, so its keys hit it whatever else they match
  rule.key = random_key();
  rule.rule_id = alloc_rule();
  exact_cmd(CMD_EXACT_INSERT, 0, rule.key, rule.rule_id, 16'hFFFF, random_action(), 0, rec);
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_OK, $sformatf("rule insert: %s", rec.status.name()));
  settle();

  // both lanes near the top, with the sum 2 packets and 1000 bytes short
  // of 2^64, so the sum and lane 0 both wrap
  preload_lane(0, rule.rule_id, 64'hFFFF_FFFF_FFFF_FFFD, 64'hFFFF_FFFF_FFFF_EC78);
  preload_lane(1, rule.rule_id, 64'h1, 64'h0FA0);
  packets = 64'hFFFF_FFFF_FFFF_FFFE;
  bytes = 64'hFFFF_FFFF_FFFF_FC18;
  raw_stats_read(rule.rule_id, 1'b0, packets, bytes, "preloaded rule counters");

  for (int idx = 0; idx < 12; idx++) offer_key(rule.key, 1000 + rng.below(8000));
  drain();
  hits = 0;
  foreach (u_keys.results[idx]) begin
    if (idx < u_keys.accepted.size() && u_keys.results[idx].hit &&
        u_keys.results[idx].rule_id == RULE_ID_W'(rule.rule_id)) begin
      hits++;
      packets += 1;
      bytes += 64'(u_keys.accepted[idx].length);
    end
  end
  check(hits == 12, $sformatf("%0d of 12 keys hit rule %0d", hits, rule.rule_id));
  settle();
  repeat (64) @(posedge clk);
  raw_stats_read(rule.rule_id, 1'b0, packets, bytes, "rule counters counted across 2^64");
  raw_stats_read(rule.rule_id, 1'b1, packets, bytes, "wrapped rule counters read with clear");
  raw_stats_read(rule.rule_id, 1'b0, 64'h0, 64'h0, "rule counters after the clear");
  note($sformatf("rule %0d counted %0d hits across 2^64 to %0d packets %0d bytes", rule.rule_id,
                 hits, packets, bytes));
endtask

typedef struct {
  int unsigned          rule_id;
  int unsigned          timeout;
  logic [TIMEOUT_W-1:0] idle;
  int unsigned          events;
} idle_case_t;

task automatic idle_saturation();
  idle_case_t cases[4];
  inv_evt_t events[$];
  longint seen[$];
  inv_cmd_rec rec;
  inv_key_t value;
  // saturated counts stay at or above any timeout, a count one short
  // reaches it, and a timeout of 0 never reports
  cases[0] = '{RULE_IDS / 4, IDLE_MAX, TIMEOUT_W'(IDLE_MAX), 1};
  cases[1] = '{RULE_IDS / 4 + 1, 9, TIMEOUT_W'(IDLE_MAX), 1};
  cases[2] = '{RULE_IDS / 4 + 2, IDLE_MAX, TIMEOUT_W'(IDLE_MAX - 1), 1};
  cases[3] = '{RULE_IDS / 4 + 3, 0, TIMEOUT_W'(IDLE_MAX), 0};
  foreach (cases[idx]) begin
    value = stim.wide_key();
    exact_cmd(CMD_EXACT_INSERT, idx % NUM_BANKS, value, cases[idx].rule_id, 10, random_action(),
              cases[idx].timeout, rec);
    u_host.wait_done(rec, 20000);
    check(rec.status == ST_OK, $sformatf("rule %0d insert: %s", cases[idx].rule_id,
                                         rec.status.name()));
  end
  repeat (64) @(posedge clk);
  foreach (cases[idx]) preload_idle(cases[idx].rule_id, cases[idx].timeout, cases[idx].idle);

  // two passes at least, so every rule is visited once or more
  age_passes(RULE_IDS - 7, 2, events, seen);
  foreach (cases[idx]) begin
    check(count_events(events, cases[idx].rule_id) == int'(cases[idx].events), $sformatf(
          "rule %0d, timeout %0d, idle count preloaded to %0d: %0d expiry events, %0d expected",
          cases[idx].rule_id, cases[idx].timeout, cases[idx].idle,
          count_events(events, cases[idx].rule_id), cases[idx].events));
  end
  check(events.size() == 3, $sformatf("%0d expiry events, 3 expected", events.size()));
endtask

task automatic evt_drops_wrap();
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned REFUSED = 2;
  localparam logic [31:0] PRELOAD = 32'hFFFF_FFFE;
  inv_cmd_rec rec;
  logic [31:0] value;
  logic [31:0] previous;
  logic [31:0] status;
  longint start;
  int unsigned base;
  base = RULE_IDS / 2;
  for (int idx = 0; idx < int'(QUEUE_DEPTH + REFUSED); idx++) begin
    exact_cmd(CMD_EXACT_INSERT, idx % NUM_BANKS, stim.wide_key(), base + idx, 10,
              random_action(), 1, rec);
    if (u_host.outstanding.size() > 5) u_host.wait_all(20000);
  end
  u_host.wait_all(20000);
  reg_check(REG_STATUS, 32'h1, "STATUS before the refusals");
  preload_refusals(1'b1, PRELOAD);
  reg_check(REG_EVT_DROPS, PRELOAD, "EVT_DROPS after its preload");

  // one pass fills the queue and refuses the rest; the count only climbs,
  // one a refusal, from the preload across 2^32
  u_host.reg_write(REG_AGE_TICK, 1);
  previous = PRELOAD;
  start = cycle;
  do begin
    repeat (200) @(posedge clk);
    u_host.reg_read(REG_EVT_DROPS, value);
    check(value - PRELOAD >= previous - PRELOAD && value - PRELOAD < 1000, $sformatf(
          "EVT_DROPS reads %h after %h, counting up from %h", value, previous, PRELOAD));
    previous = value;
  end while (value - PRELOAD < REFUSED && cycle - start < 3 * PASS_BOUND);
  u_host.reg_write(REG_AGE_TICK, 0);
  check(value - PRELOAD >= REFUSED && value < PRELOAD, $sformatf(
        "EVT_DROPS reads %h after %0d refusals from %h", value, REFUSED, PRELOAD));
  u_host.reg_read(REG_STATUS, status);
  check(status[STATUS_EVT_LEVEL+:5] == QUEUE_DEPTH, $sformatf(
        "STATUS %h with the event queue full", status));
  note($sformatf("EVT_DROPS wrapped from %h to %h", PRELOAD, value));
  u_host.reg_write(REG_ERROR, 32'h1 << ERR_EVT_OVERFLOW);
endtask

task automatic test_spec_counter_wrap();
  start_up();
  watch_reserve(3);
  setup_profiles();
  port_counter_wrap();
  rule_counter_wrap();
  idle_saturation();
  evt_drops_wrap();
endtask

// =============================================================================
// spec_command_fifo
// =============================================================================
// With RESERVE = 0 and a key taken in every cycle, a command other than
// STATS_READ cannot progress, so the one executing is held. The FIFO then
// takes exactly 8 more doorbells and refuses the next, which also counts
// DB_REFUSED across its wrap.
bit          hold_watch = 1'b0;
longint      hold_cycles;
longint      hold_gaps;

always @(posedge clk) begin
  if (hold_watch) begin
    hold_cycles++;
    if (!(key_valid && key_ready)) hold_gaps++;
  end
end

task automatic held_command_fifo();
  localparam logic [31:0] PRELOAD = 32'hFFFF_FFFE;
  inv_cmd_t cmd;
  inv_cmd_rec held;
  inv_cmd_rec rec;
  inv_cmd_rec queued[$];
  logic [1:0] resp;
  logic [31:0] value;
  int unsigned accepted;
  preload_refusals(1'b0, PRELOAD);
  reg_check(REG_DB_REFUSED, PRELOAD, "DB_REFUSED after its preload");

  // keys that miss, offered in every cycle with no reservation
  watch_reserve(0);
  u_keys.offer_always();
  for (int idx = 0; idx < 4000; idx++) offer_key(random_key(), 64 + rng.below(1000));
  while (u_keys.accepted.size() < 64) @(posedge clk);
  hold_cycles = 0;
  hold_gaps = 0;
  hold_watch = 1'b1;

  // the held command, given time to start
  cmd = blank_cmd(CMD_EXACT_INSERT);
  cmd.bank = BANK_W'(NUM_BANKS - 1);
  cmd.key = random_key();
  cmd.rule_id = RULE_ID_W'(alloc_rule());
  cmd.prio = 16'd5;
  cmd.action = forward_action(3);
  u_host.issue(cmd, held, resp);
  check(resp == 2'b00, $sformatf("doorbell of the held command answered %0d", resp));
  repeat (64) @(posedge clk);

  // exactly 8 more, then refusals
  accepted = 0;
  for (int idx = 0; idx < 11; idx++) begin
    u_host.issue(blank_cmd(CMD_NOP), rec, resp);
    if (idx < 8) begin
      check(resp == 2'b00, $sformatf(
            "doorbell %0d behind the held command answered %0d, 8 must be queued", idx + 1, resp));
    end else begin
      check(resp == 2'b10, $sformatf(
            "doorbell %0d behind the held command answered %0d with 8 queued", idx + 1, resp));
      u_host.reg_read(REG_DB_REFUSED, value);
      check(value == PRELOAD + 32'(idx - 7), $sformatf(
            "DB_REFUSED reads %h after %0d refusals from %h", value, idx - 7, PRELOAD));
    end
    if (resp == 2'b00) begin
      accepted++;
      queued.push_back(rec);
    end
  end
  u_host.reg_read(REG_STATUS, value);
  check(value == 32'h0000_0007, $sformatf(
        "STATUS %h with the held command and 8 queued, 0x7 expected", value));
  reg_check(REG_ERROR, 32'h1 << ERR_DOORBELL_FULL, "ERROR after the refusals");
  hold_watch = 1'b0;
  check(hold_gaps == 0, $sformatf(
        "a key was not taken in %0d of %0d cycles with RESERVE 0, so the command was not held",
        hold_gaps, hold_cycles));
  note($sformatf("held for %0d cycles, %0d doorbells queued behind the held command",
                 hold_cycles, accepted));

  // released by stopping the keys; all 9 complete in order
  while (u_keys.pending.size() > 1) void'(u_keys.pending.pop_back());
  u_host.wait_all(20000);
  check(held.done && held.status == ST_OK, $sformatf("held command: %s",
                                                     held.done ? held.status.name() : "not done"));
  foreach (queued[idx]) begin
    check(queued[idx].done && queued[idx].status == ST_BAD_ARG, $sformatf(
          "queued NOP %0d: %s", idx, queued[idx].done ? queued[idx].status.name() : "not done"));
  end
  u_host.reg_write(REG_ERROR, 32'h1 << ERR_DOORBELL_FULL);
  reg_check(REG_DB_REFUSED, 32'h1, "DB_REFUSED at the end");
  settle();
  watch_reserve(3);
endtask

// RESERVE = 1 leaves no cycle for keys, while commands run in every cycle
task automatic reserve_one();
  localparam int unsigned WINDOW = 3000;
  longint taken;
  longint offered;
  int unsigned start_count;
  watch_reserve(1);
  u_keys.offer_always();
  start_count = u_keys.accepted.size();
  for (int idx = 0; idx < 200; idx++) offer_key(random_key(), 64);
  taken = 0;
  offered = 0;
  fork
    begin
      repeat (WINDOW) begin
        @(posedge clk);
        checks++;
        if (key_valid) offered++;
        if (key_ready) begin
          taken++;
          fail("key_ready high with RESERVE 1");
        end
      end
    end
    install_rules(NUM_BANKS + 2, 100);
  join
  check(offered == WINDOW && u_keys.accepted.size() == start_count, $sformatf(
        "RESERVE 1: a key offered in %0d of %0d cycles, %0d accepted", offered, WINDOW,
        u_keys.accepted.size() - start_count));
  watch_reserve(3);
  settle();
endtask

// EXACT_INSERT completing EXISTS for keys in the buckets and in the stash,
// alone in the command path while keys take two of every three cycles
task automatic exists_latency();
  localparam int unsigned SAME_HASH = 16;
  inv_key_t keys[$];
  inv_cmd_rec rec;
  logic [31:0] target;
  longint worst;
  bit stop;
  set_profile(FULL_BANK, '1, 128, 128, FULL_SEED);
  target = rng.next();
  for (int idx = 0; idx < int'(SAME_HASH); idx++) keys.push_back(key_with_hash(fill_key(), target));
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_CPL);
  u_host.poll_gap = 1;
  u_keys.offer_always();
  worst = 0;
  stop = 1'b0;
  fork
    begin
      while (!stop) begin
        if (u_keys.pending.size() < 100) begin
          for (int idx = 0; idx < 100; idx++) begin
            offer_key(rng.chance(70) ? keys[rng.below(keys.size())] : random_key(),
                      64 + rng.below(1400));
          end
        end
        @(posedge clk);
      end
    end
    begin
      repeat (100) @(posedge clk);
      for (int round = 0; round < 2; round++) begin
        for (int idx = 0; idx < int'(SAME_HASH); idx++) begin
          longint latency;
          exact_cmd(CMD_EXACT_INSERT, FULL_BANK, keys[idx], alloc_rule(), 100 + idx,
                    forward_action(idx), 0, rec);
          u_host.wait_done(rec, 20000);
          latency = posted_cycle(rec) - rec.response_cycle;
          if (round == 0) begin
            check(rec.status == ST_OK, $sformatf("same-hash insert %0d: %s", idx,
                                                 rec.status.name()));
          end else begin
            check(rec.status == ST_EXISTS && latency <= INSERT_BOUND + IRQ_DELAY, $sformatf(
                  "insert of present key %0d: %s posted %0d cycles after its doorbell response",
                  idx, rec.status.name(), latency));
            if (latency > worst) worst = latency;
          end
          // the first key again while it is alone in its buckets
          if (round == 0 && idx == 0) begin
            exact_cmd(CMD_EXACT_INSERT, FULL_BANK, keys[0], alloc_rule(), 7, forward_action(1), 0,
                      rec);
            u_host.wait_done(rec, 20000);
            latency = posted_cycle(rec) - rec.response_cycle;
            check(rec.status == ST_EXISTS && latency <= INSERT_BOUND + IRQ_DELAY, $sformatf(
                  "insert of the present key alone: %s posted %0d cycles after its response",
                  rec.status.name(), latency));
          end
        end
      end
      stop = 1'b1;
    end
  join
  settle();
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);
  note($sformatf("EXISTS completions of %0d keys of one hash: longest %0d cycles", SAME_HASH,
                 worst));
endtask

task automatic test_spec_command_fifo();
  start_up();
  watch_reserve(3);
  setup_profiles();
  held_command_fifo();
  reserve_one();
  exists_latency();
endtask

// =============================================================================
// spec_drain_read
// =============================================================================
// Keys of one rule in every cycle they can take while the rule is removed by
// EXACT_DELETE, TCAM_DELETE or a TCAM_WRITE that retires its slot. The
// removal may post its completion only once every key looked up before its
// commit point has given its result, and the last key that hit the rule
// gives the latest such result. The completion is seen on irq_o with only
// the cpl cause enabled, and a STATS_READ queued behind the removal must
// return every hit.
task automatic drain_phase(input int unsigned kind);
  string       name;
  inv_key_t    old_key;
  inv_cmd_t    cmd;
  inv_cmd_rec  removal;
  inv_cmd_rec  read;
  inv_cmd_rec  rec;
  int unsigned rule_id;
  int unsigned slot;
  int unsigned packets;
  longint unsigned bytes;
  longint      last_hit;
  longint      posted;
  bit          stop;
  name = (kind == 0) ? "EXACT_DELETE" : (kind == 1) ? "TCAM_DELETE" : "TCAM_WRITE with retire";
  rule_id = alloc_rule();
  slot = free_slot();
  old_key = random_key();
  old_key.ip_proto = 8'(110 + kind);
  if (kind == 0) begin
    exact_cmd(CMD_EXACT_INSERT, 0, old_key, rule_id, 700, random_action(), 0, rec);
  end else begin
    tcam_cmd(CMD_TCAM_WRITE, slot, old_key, full_mask(), rule_id, 700, random_action(), 0, 1'b0,
             0, rec);
  end
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_OK, $sformatf("%s: install: %s", name, rec.status.name()));
  settle();

  stop = 1'b0;
  fork
    begin
      while (!stop) begin
        if (u_keys.pending.size() < 50) begin
          for (int idx = 0; idx < 50; idx++) offer_key(old_key, 60 + rng.below(9000));
        end
        @(posedge clk);
      end
    end
    begin
      while (u_keys.accepted.size() < 200 + 20 * kind) @(posedge clk);
      case (kind)
        0: begin
          cmd = blank_cmd(CMD_EXACT_DELETE);
          cmd.bank = BANK_W'(0);
          cmd.key = old_key;
        end
        1: begin
          cmd = blank_cmd(CMD_TCAM_DELETE);
          cmd.slot = TSLOT_W'(slot);
        end
        default: begin
          cmd = blank_cmd(CMD_TCAM_WRITE);
          cmd.slot = TSLOT_W'((slot + 1) % TCAM_ENTRIES);
          cmd.key = ~old_key;
          cmd.mask = full_mask();
          cmd.rule_id = RULE_ID_W'(alloc_rule());
          cmd.prio = 16'd10;
          cmd.action = random_action();
          cmd.retire_en = 1'b1;
          cmd.retire_slot = TSLOT_W'(slot);
        end
      endcase
      u_host.send(cmd, removal);
      cmd = blank_cmd(CMD_STATS_READ);
      cmd.rule_id = RULE_ID_W'(rule_id);
      u_host.send(cmd, read);
      u_host.wait_done(read, 20000);
      repeat (100) @(posedge clk);
      stop = 1'b1;
    end
  join
  drain();

  // hits of the rule and the result of the last one
  packets = 0;
  bytes = 0;
  last_hit = -1;
  foreach (u_keys.results[idx]) begin
    if (idx >= u_keys.accepted.size()) break;
    if (u_keys.results[idx].hit && u_keys.results[idx].rule_id == RULE_ID_W'(rule_id)) begin
      packets++;
      bytes += u_keys.accepted[idx].length;
      last_hit = u_keys.results[idx].result_cycle;
    end
  end
  posted = first_after(irq_rises, removal.accept_cycle);
  settle();
  check(removal.done && removal.status == ST_OK, $sformatf("%s under keys: %s", name,
        removal.done ? removal.status.name() : "no completion"));
  check(packets != 0 && last_hit > removal.accept_cycle, $sformatf(
        "%s: %0d hits, the last result at %0d, doorbell taken at %0d", name, packets, last_hit,
        removal.accept_cycle));
  check(posted >= last_hit && posted <= removal.done_cycle, $sformatf(
        "%s: completion raised irq_o at %0d, before the result of its last hit key at %0d",
        name, posted, last_hit));
  check(read.done && read.status == ST_OK && read.data0 == packets && read.data1 == bytes,
        $sformatf("%s: STATS_READ behind it returned %0d packets %0d bytes, the rule had %0d and %0d",
                  name, read.data0, read.data1, packets, bytes));
  note($sformatf("%s: last hit result at %0d, completion on irq_o at %0d, %0d hits", name,
                 last_hit, posted, packets));
endtask

task automatic test_spec_drain_read();
  start_up();
  watch_reserve(3);
  setup_profiles();
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_CPL);
  u_host.poll_gap = 1;
  u_keys.offer_always();
  for (int kind = 0; kind < 3; kind++) drain_phase(kind);
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);
endtask

// =============================================================================
// spec_register_order
// =============================================================================
// One rule of the write order step, drawn as add_rule draws an exact rule.
// Keys of the small random universe often share a masked key, so the draw
// is repeated until the model gives the rule its own key and leaves it every
// earlier key it matches to that key's rule. A tie counts as a clash.
task automatic add_order_rule(input inv_key_t earlier[$], output rule_t rule,
                              inout int unsigned rejected);
  inv_rule winner;
  int unsigned prio;
  bit clash;
  rule.rule_id = alloc_rule();
  rule.slot = 0;
  forever begin
    rule.key = random_key();
    // the ternary draw of add_rule, so that seeds without a clash keep
    // their stimulus
    void'(rng.chance(0));
    rule.unit = rng.below(NUM_BANKS);
    prio = rng.below(1000);
    winner = model.lookup(rule.key, model.version);
    clash = winner != null && winner.prio >= prio;
    foreach (earlier[idx]) begin
      if (model.masked_key(rule.unit, earlier[idx], model.version) ==
          model.masked_key(rule.unit, rule.key, model.version)) begin
        winner = model.lookup(earlier[idx], model.version);
        if (winner == null || prio >= winner.prio) clash = 1'b1;
      end
    end
    if (!clash) break;
    rejected++;
  end
  exact_cmd(CMD_EXACT_INSERT, rule.unit, rule.key, rule.rule_id, prio, random_action(), 0,
            rule.rec);
endtask

// Writes go out one at a time, each as soon as the one before is answered.
// STATS_READs of four rules with distinct counts are staged and rung back to
// back, so the rule ID of one is written in the cycles right after the
// doorbell of the one before and right before its own doorbell.
task automatic write_order();
  localparam int unsigned HOT = 4;
  localparam int unsigned READS = 24;
  rule_t hot[HOT];
  inv_key_t hot_keys[$];
  int unsigned packets[HOT];
  longint unsigned bytes[HOT];
  int unsigned rejected;
  inv_cmd_rec recs[$];
  inv_cmd_t cmd;
  rejected = 0;
  for (int rule = 0; rule < int'(HOT); rule++) begin
    add_order_rule(hot_keys, hot[rule], rejected);
    hot_keys.push_back(hot[rule].key);
    u_host.wait_done(hot[rule].rec, 20000);
    check(hot[rule].rec.status == ST_OK, $sformatf("rule %0d insert: %s", rule,
                                                   hot[rule].rec.status.name()));
    packets[rule] = 0;
    bytes[rule] = 0;
    for (int hit = 0; hit <= rule; hit++) begin
      int unsigned length;
      length = 100 + 1000 * rule + hit;
      offer_key(hot[rule].key, length);
      packets[rule]++;
      bytes[rule] += length;
    end
  end
  note($sformatf("%0d rule draws rejected for a clash with an earlier rule", rejected));
  settle();
  repeat (64) @(posedge clk);

  u_host.max_outstanding = 8;
  for (int idx = 0; idx < int'(READS); idx++) begin
    inv_cmd_rec rec;
    cmd = blank_cmd(CMD_STATS_READ);
    cmd.rule_id = RULE_ID_W'(hot[idx%HOT].rule_id);
    u_host.send(cmd, rec);
    recs.push_back(rec);
  end
  u_host.wait_all(20000);
  u_host.max_outstanding = 6;
  foreach (recs[idx]) begin
    int unsigned rule;
    rule = idx % HOT;
    check(recs[idx].done && recs[idx].status == ST_OK && recs[idx].data0 == packets[rule] &&
              recs[idx].data1 == bytes[rule], $sformatf(
          "STATS_READ %0d of rule %0d: %0d packets %0d bytes, %0d and %0d expected", idx,
          hot[rule].rule_id, recs[idx].data0, recs[idx].data1, packets[rule], bytes[rule]));
  end

  // one register written several times in a row keeps the last value
  u_host.reg_write(REG_CMD_SEED, 32'h1111_2222);
  u_host.reg_write(REG_CMD_SEED, 32'h3333_4444);
  u_host.reg_write(REG_CMD_SEED, 32'h5555_6666);
  reg_check(REG_CMD_SEED, 32'h5555_6666, "CMD_SEED after three writes");
  u_host.reg_write(REG_IRQ_ENABLE, 32'h7);
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);
  reg_check(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after writes of 0x7 and 0");
  u_host.staged.delete();
  reserve_watch = 1'b0;
  u_host.reg_write(REG_RESERVE, 32'h5);
  u_host.reg_write(REG_RESERVE, 32'h2);
  u_host.reg_write(REG_RESERVE, 32'h3);
  repeat (4) @(posedge clk);
  reserve_expect = 3;
  last_low = -1;
  reserve_watch = 1'b1;
  reg_check(REG_RESERVE, 32'h3, "RESERVE after writes of 5, 2 and 3");
  offer_keys(200, 30);
  settle();
endtask

// -----------------------------------------------------------------------------
// ERROR set in the cycle of its clear
// -----------------------------------------------------------------------------
// With the event queue full, three idle rules far apart are refused at each
// pass, each in the same cycle of its pass. irq_o with only the error cause
// enabled shows ERROR.evt_overflow a fixed delay later, so a refusal shows
// as a rise and a clear as a fall. Two passes measure the clear delay and
// the pass period, and in the next pass the clear is offered so that it
// takes effect one cycle before, in, and one cycle after the cycle of the
// refusal of each rule in turn.
task automatic error_clear_race();
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned REFUSED = 3;
  localparam int unsigned RULES = QUEUE_DEPTH + REFUSED;
  inv_cmd_rec rec;
  inv_bus_req req;
  longint rises[$];
  longint clear_delay;
  longint start;
  longint shift;
  int unsigned spacing;
  logic [31:0] value;
  spacing = (RULE_IDS - 2) / RULES;
  for (int idx = 0; idx < int'(RULES); idx++) begin
    exact_cmd(CMD_EXACT_INSERT, idx % NUM_BANKS, stim.wide_key(), 1 + idx * spacing, 10,
              random_action(), 1, rec);
    if (u_host.outstanding.size() > 5) u_host.wait_all(20000);
  end
  u_host.wait_all(20000);
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_ERROR);
  repeat (100) @(posedge clk);
  u_host.reg_write(REG_AGE_TICK, 1);

  // rises of three passes, each cleared 40 cycles later but the last
  clear_delay = -1;
  start = cycle;
  while (rises.size() < 3 * REFUSED && cycle - start < 6 * PASS_BOUND) begin
    longint rise;
    longint fall;
    @(negedge clk);
    if (!irq) continue;
    // the rise is logged at the edge after irq_o rose
    @(negedge clk);
    rise = irq_rises[$];
    rises.push_back(rise);
    if (rises.size() == 3 * REFUSED) break;
    repeat (40) @(posedge clk);
    u_host.u_master.write_from(REG_ERROR, 32'h1 << ERR_EVT_OVERFLOW, cycle + 2, req);
    repeat (8) @(posedge clk);
    fall = first_after(irq_falls, req.offered);
    check(fall > 0 && (clear_delay < 0 || fall - req.offered == clear_delay), $sformatf(
          "clear of ERROR offered at %0d: irq_o fell at %0d, %0d cycles after the offer",
          req.offered, fall, clear_delay));
    if (clear_delay < 0) clear_delay = fall - req.offered;
  end
  check(rises.size() == 3 * REFUSED, $sformatf("%0d refusals seen on irq_o in %0d cycles",
                                                 rises.size(), cycle - start));
  if (rises.size() != 3 * REFUSED || clear_delay < 0) return;
  for (int idx = 0; idx < int'(REFUSED); idx++) begin
    check(rises[REFUSED+idx] - rises[idx] > longint'(2 * RULE_IDS) && rises[2*REFUSED+idx] -
              rises[REFUSED+idx] > longint'(2 * RULE_IDS), $sformatf(
          "refusals of rule %0d at %0d, %0d and %0d, passes at least %0d cycles apart expected",
          idx, rises[idx], rises[REFUSED+idx], rises[2*REFUSED+idx], 2 * RULE_IDS));
  end

  // the next pass, one rule a trial; each prediction takes the shift the
  // earlier trials of the pass have shown
  shift = 0;
  for (int idx = 0; idx < int'(REFUSED); idx++) begin
    longint predicted;
    longint offer;
    longint fall;
    longint rise;
    int offset;
    offset = idx - 1;
    predicted = 2 * rises[2*REFUSED+idx] - rises[REFUSED+idx] + shift;
    offer = predicted - clear_delay + offset;
    check(offer > cycle + 4, $sformatf("trial %0d: offer at %0d is already past", idx, offer));
    u_host.u_master.write_from(REG_ERROR, 32'h1 << ERR_EVT_OVERFLOW, offer, req);
    repeat (12) @(posedge clk);
    fall = first_after(irq_falls, offer);
    if (fall > offer + clear_delay + 8) fall = -1;
    rise = first_after(irq_rises, offer);
    if (rise > offer + clear_delay + 8) rise = -1;
    u_host.reg_read(REG_ERROR, value);
    check(req.offered == offer, $sformatf("clear offered at %0d, planned %0d", req.offered,
                                         offer));
    case (offset)
      -1: begin
        // taken one cycle before the refusal: a one-cycle gap
        check(fall == predicted - 1 && rise == predicted && value[ERR_EVT_OVERFLOW], $sformatf(
              {"clear one cycle ahead of the refusal predicted at %0d: irq_o fell at %0d and ",
               "rose at %0d, ERROR %h"}, predicted, fall, rise, value));
        if (rise > 0) shift += rise - predicted;
      end
      0: begin
        check(fall < 0 && value[ERR_EVT_OVERFLOW], $sformatf(
              {"clear of ERROR.evt_overflow in the cycle of a refusal at %0d: irq_o fell at ",
               "%0d, ERROR %h, the bit must stay set"}, predicted, fall, value));
      end
      default: begin
        check(fall == predicted + 1 && rise < 0 && !value[ERR_EVT_OVERFLOW], $sformatf(
              {"clear one cycle after the refusal predicted at %0d: irq_o fell at %0d, rose ",
               "at %0d, ERROR %h"}, predicted, fall, rise, value));
      end
    endcase
    note($sformatf("clear %0d cycle(s) from the refusal at %0d: fall %0d rise %0d ERROR %h",
                   offset, predicted, fall, rise, value));
  end
  u_host.reg_write(REG_AGE_TICK, 0);
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);
  note($sformatf("pass period %0d cycles, clear seen on irq_o %0d cycles after its offer",
                 rises[2*REFUSED] - rises[REFUSED], clear_delay));
endtask

task automatic test_spec_register_order();
  start_up();
  watch_reserve(3);
  setup_profiles();
  write_order();
  error_clear_race();
endtask

// =============================================================================
// spec_aging_rules
// =============================================================================
// Rules of timeout 1 with passes back to back. Markers spread over the rule
// IDs report at every pass and are re-armed by a modify, which times the
// visit of each. Pairs of rules with nearby IDs, one hit once before aging
// starts and one never hit, show whether the hit bit survived the commands
// given in between: with the bit set the rule reports one pass after its
// partner, with the bit cleared in the same pass. In the last passes each
// marker is deleted at an offset from its visit, and an expiry event of it
// must never follow the completion of its delete. STATUS holds both queue
// levels, so each read is one snapshot of the two.
typedef struct {
  int unsigned rule_id;
  bit          ternary;
  int unsigned bank;
  int unsigned slot;
  inv_key_t    key;
  inv_action_t action;
} age_rule_t;

age_rule_t   markers[$];
age_rule_t   pairs[$];
string       pair_name[$];
bit          pair_cleared[$];
longint      event_at[int unsigned][$];

task automatic age_rule_install(ref age_rule_t rule, input bit expect_ok);
  inv_cmd_rec rec;
  if (rule.ternary) begin
    tcam_cmd(CMD_TCAM_WRITE, rule.slot, rule.key, full_mask(), rule.rule_id, 50, rule.action, 1,
             1'b0, 0, rec);
  end else begin
    exact_cmd(CMD_EXACT_INSERT, rule.bank, rule.key, rule.rule_id, 50, rule.action, 1, rec);
  end
  if (expect_ok) begin
    u_host.wait_done(rec, 20000);
    check(rec.status == ST_OK, $sformatf("rule %0d install: %s", rule.rule_id,
                                         rec.status.name()));
  end
endtask

function automatic inv_cmd_t age_rule_command(input age_rule_t rule, input inv_opcode_e opcode);
  inv_cmd_t cmd;
  cmd = blank_cmd(opcode);
  cmd.bank = BANK_W'(rule.bank);
  cmd.slot = TSLOT_W'(rule.slot);
  cmd.key = rule.key;
  cmd.mask = full_mask();
  cmd.rule_id = RULE_ID_W'(rule.rule_id);
  cmd.prio = 16'd50;
  cmd.action = rule.action;
  cmd.timeout = TIMEOUT_W'(1);
  return cmd;
endfunction

// the commands each hit rule of a pair goes through
task automatic pair_commands(input int unsigned index);
  age_rule_t rule;
  age_rule_t other;
  inv_cmd_t cmd;
  inv_action_t reserved;
  rule = pairs[2*index];
  other = pairs[0];
  reserved = rule.action;
  reserved.kind = inv_act_kind_e'(2'd3);
  case (index)
    0: pair_name.push_back("no command");
    1: begin
      pair_name.push_back("STATS_READ");
      u_host.expect_status(age_rule_command(rule, CMD_STATS_READ), ST_OK, "STATS_READ");
    end
    2: begin
      pair_name.push_back("STATS_READ with clear");
      cmd = age_rule_command(rule, CMD_STATS_READ);
      cmd.clear = 1'b1;
      u_host.expect_status(cmd, ST_OK, "STATS_READ with clear");
    end
    3: begin
      pair_name.push_back("EXACT_MODIFY");
      u_host.expect_status(age_rule_command(rule, CMD_EXACT_MODIFY), ST_OK, "EXACT_MODIFY");
    end
    4: begin
      pair_name.push_back("EXACT_INSERT of its key, EXISTS");
      u_host.expect_status(age_rule_command(rule, CMD_EXACT_INSERT), ST_EXISTS,
                           "EXACT_INSERT again");
    end
    5: begin
      pair_name.push_back("EXACT_INSERT of its rule ID, EXISTS and BAD_ARG");
      cmd = age_rule_command(other, CMD_EXACT_INSERT);
      cmd.rule_id = RULE_ID_W'(rule.rule_id);
      u_host.expect_status(cmd, ST_EXISTS, "EXACT_INSERT of a present key");
      cmd = age_rule_command(rule, CMD_EXACT_INSERT);
      cmd.key = random_key();
      cmd.action = reserved;
      u_host.expect_status(cmd, ST_BAD_ARG, "EXACT_INSERT of a reserved action");
    end
    6: begin
      pair_name.push_back("TCAM_MODIFY");
      u_host.expect_status(age_rule_command(rule, CMD_TCAM_MODIFY), ST_OK, "TCAM_MODIFY");
    end
    7: begin
      pair_name.push_back("TCAM_WRITE to its slot, BUSY");
      u_host.expect_status(age_rule_command(rule, CMD_TCAM_WRITE), ST_BUSY,
                           "TCAM_WRITE to a valid slot");
    end
    8: begin
      pair_name.push_back("TCAM_WRITE of its rule ID, BAD_ARG");
      cmd = age_rule_command(rule, CMD_TCAM_WRITE);
      cmd.slot = TSLOT_W'(TCAM_ENTRIES - 1);
      cmd.action = reserved;
      u_host.expect_status(cmd, ST_BAD_ARG, "TCAM_WRITE of a reserved action");
    end
    9: begin
      pair_name.push_back("NOT_FOUND, BUSY and NOP commands");
      cmd = age_rule_command(rule, CMD_EXACT_DELETE);
      cmd.key = random_key();
      u_host.expect_status(cmd, ST_NOT_FOUND, "EXACT_DELETE of an absent key");
      cmd.opcode = CMD_EXACT_MODIFY;
      u_host.expect_status(cmd, ST_NOT_FOUND, "EXACT_MODIFY of an absent key");
      cmd = age_rule_command(rule, CMD_TCAM_DELETE);
      cmd.slot = TSLOT_W'(TCAM_ENTRIES - 1);
      u_host.expect_status(cmd, ST_NOT_FOUND, "TCAM_DELETE of an invalid slot");
      cmd.opcode = CMD_TCAM_MODIFY;
      u_host.expect_status(cmd, ST_NOT_FOUND, "TCAM_MODIFY of an invalid slot");
      cmd = blank_cmd(CMD_PROFILE_SET);
      cmd.bank = BANK_W'(rule.bank);
      u_host.expect_status(cmd, ST_BUSY, "PROFILE_SET of a bank in use");
      cmd = age_rule_command(rule, CMD_NOP);
      u_host.expect_status(cmd, ST_BAD_ARG, "NOP");
    end
    10: begin
      pair_name.push_back("EXACT_DELETE and EXACT_INSERT");
      u_host.expect_status(age_rule_command(rule, CMD_EXACT_DELETE), ST_OK, "EXACT_DELETE");
      u_host.expect_status(age_rule_command(rule, CMD_EXACT_INSERT), ST_OK, "EXACT_INSERT");
    end
    default: begin
      pair_name.push_back("TCAM_DELETE and TCAM_WRITE");
      u_host.expect_status(age_rule_command(rule, CMD_TCAM_DELETE), ST_OK, "TCAM_DELETE");
      u_host.expect_status(age_rule_command(rule, CMD_TCAM_WRITE), ST_OK, "TCAM_WRITE");
    end
  endcase
  pair_cleared.push_back(index >= 10);
endtask

// events popped at each rise of irq_o with only the evt cause enabled,
// and each marker re-armed after its report, until every marker has
// reported the given number of times
task automatic watch_markers(input int unsigned reports);
  longint start;
  bit pending;
  start = cycle;
  pending = 1'b1;
  while (pending && cycle - start < (reports + 1) * PASS_BOUND) begin
    inv_evt_t events[$];
    longint seen[$];
    longint rise;
    @(negedge clk);
    if (!irq) continue;
    // the rise is logged at the edge after irq_o rose
    @(negedge clk);
    rise = irq_rises[$];
    read_events(events, seen);
    foreach (events[idx]) begin
      int unsigned rule_id;
      rule_id = events[idx].rule_id;
      event_at[rule_id].push_back((idx == 0) ? rise : seen[idx]);
      foreach (markers[pick]) begin
        if (markers[pick].rule_id == rule_id) begin
          inv_cmd_rec rec;
          u_host.send(age_rule_command(markers[pick], markers[pick].ternary ? CMD_TCAM_MODIFY :
                                                      CMD_EXACT_MODIFY), rec);
        end
      end
    end
    repeat (4) @(posedge clk);
    pending = 1'b0;
    foreach (markers[pick]) begin
      if (!event_at.exists(markers[pick].rule_id) ||
          event_at[markers[pick].rule_id].size() < reports) begin
        pending = 1'b1;
      end
    end
    foreach (pairs[pick]) if (!event_at.exists(pairs[pick].rule_id)) pending = 1'b1;
  end
  check(!pending, $sformatf("markers not all reported %0d times in %0d cycles", reports,
                            cycle - start));
endtask

// one delete at an offset from the predicted event of a marker
int unsigned race_outcomes[4];
longint      widest_gap;

// STATUS read back to back, with nothing popped, until end_at has passed,
// a completion has shown and after_cpl more snapshots are taken; the event
// level of every snapshot and the first snapshot with a completion
task automatic status_snapshots(input longint end_at, input int unsigned after_cpl,
                                input longint give_up, ref int unsigned levels[$],
                                output int first_cpl);
  inv_bus_req req;
  logic [31:0] status;
  longint last_accept;
  int snapshots;
  first_cpl = -1;
  snapshots = 0;
  last_accept = -1;
  while (cycle < end_at || first_cpl < 0 || snapshots < first_cpl + int'(after_cpl)) begin
    u_host.u_master.read_from(REG_STATUS, 0, req);
    status = req.data;
    if (last_accept >= 0 && req.accepted - last_accept > widest_gap) begin
      widest_gap = req.accepted - last_accept;
    end
    last_accept = req.accepted;
    levels.push_back(status[STATUS_EVT_LEVEL+:5]);
    if (first_cpl < 0 && status[STATUS_CPL_LEVEL+:5] != 0) first_cpl = snapshots;
    snapshots++;
    if (cycle > give_up) break;
  end
endtask

// first snapshot whose event level shows the event at place
function automatic int first_level_above(const ref int unsigned levels[$], input int place);
  foreach (levels[shot]) if (levels[shot] > place) return shot;
  return -1;
endfunction

task automatic delete_race(input int unsigned pick, input longint predicted, input int offset);
  inv_cmd_rec rec;
  inv_evt_t events[$];
  longint seen[$];
  age_rule_t rule;
  longint ring;
  longint end_at;
  int first_cpl;
  int first_evt;
  int found;
  int place;
  int unsigned levels[$];
  rule = markers[pick];
  ring = predicted + offset;
  u_host.wait_all(20000);
  if (cycle + 80 > ring) begin
    race_outcomes[2]++;
    return;
  end
  while (cycle + 70 < ring) @(posedge clk);
  u_host.poll_enable = 1'b0;
  rec = u_host.queue_command(age_rule_command(rule, rule.ternary ? CMD_TCAM_DELETE :
                                              CMD_EXACT_DELETE), 1'b1);
  rec.ring_at = ring;

  // STATUS snapshots back to back until both queues have spoken
  end_at = ((ring > predicted) ? ring : predicted) + 40;
  status_snapshots(end_at, 0, end_at + 2000, levels, first_cpl);
  u_host.poll_enable = 1'b1;
  u_host.wait_done(rec, 20000);
  check(rec.done && rec.status == ST_OK, $sformatf("delete of marker %0d: %s", rule.rule_id,
                                                   rec.done ? rec.status.name() : "not done"));
  repeat (16) @(posedge clk);
  read_events(events, seen);
  found = count_events(events, rule.rule_id);
  check(found <= 1, $sformatf("delete of marker %0d: %0d events of it", rule.rule_id, found));
  foreach (events[idx]) begin
    bit known;
    known = 1'b0;
    foreach (markers[other]) if (events[idx].rule_id == markers[other].rule_id) known = 1'b1;
    check(known, $sformatf("event of rule %0d, no marker, during the deletes",
                           events[idx].rule_id));
  end
  if (found != 0) begin
    // Events are popped only after the snapshots, so the event of the
    // marker is in the queue once the level passes its place among the
    // events read. Seen first after a snapshot that showed the completion,
    // it came after the completion.
    place = event_place(events, rule.rule_id);
    first_evt = first_level_above(levels, place);
    if (first_evt >= 0 && first_evt == first_cpl) race_outcomes[3]++;
    check(first_evt >= 0 && first_evt <= first_cpl, $sformatf(
          {"marker %0d deleted %0d cycles from its predicted event at %0d: the event was ",
           "queued after the completion (snapshot %0d of the completion, %0d of the event)"},
          rule.rule_id, offset, predicted, first_cpl, first_evt));
    race_outcomes[0]++;
  end else begin
    race_outcomes[1]++;
  end
  event_at[rule.rule_id].push_back(found != 0 ? seen[0] : -1);

  // back for the next pass
  age_rule_install(rule, 1'b1);
endtask

task automatic test_spec_aging_rules();
  int unsigned count;
  int unsigned spacing;
  int unsigned race_passes;
  int unsigned base;
  inv_key_t    common_key;
  inv_action_t common_action;
  start_up();
  watch_reserve(3);
  // every field enabled, so keys that differ in one word are distinct
  // and each command stages only a few words
  for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
    set_profile(bank, '1, 128, 128, 32'hA6E0_0000 + bank);
  end
  common_key = random_key();
  common_action = forward_action(2);
  count = RULE_IDS / 250;
  if (count > 40) count = 40;
  if (count < 8) count = 8;
  spacing = 2 * ((RULE_IDS - 64) / (2 * count));
  race_passes = (RULE_IDS < 8192) ? 2 : 1;
  base = 64;

  // markers, alternately exact and ternary, on even IDs and pairs on odd ones
  for (int idx = 0; idx < int'(count); idx++) begin
    age_rule_t rule;
    rule.rule_id = base + idx * spacing;
    rule.ternary = idx % 2;
    rule.bank = idx % NUM_BANKS;
    rule.slot = idx;
    rule.key = common_key;
    rule.key[95:64] = 32'(idx);
    rule.action = common_action;
    markers.push_back(rule);
    age_rule_install(rule, 1'b1);
  end
  for (int idx = 0; idx < 12; idx++) begin
    for (int member = 0; member < 2; member++) begin
      age_rule_t rule;
      rule.rule_id = 101 + 2 * member + 2 * (idx * ((RULE_IDS - 300) / 24));
      rule.ternary = (idx >= 6 && idx <= 8) || idx == 11;
      rule.bank = idx % NUM_BANKS;
      rule.slot = 44 + 2 * (idx % 9) + member;
      rule.key = common_key;
      rule.key[95:64] = 32'h100 + 32'(2 * idx + member);
      rule.action = common_action;
      pairs.push_back(rule);
      age_rule_install(rule, 1'b1);
    end
  end

  // one hit on the first of each pair, then its commands
  for (int idx = 0; idx < 12; idx++) offer_key(pairs[2*idx].key, 100);
  settle();
  repeat (64) @(posedge clk);
  for (int idx = 0; idx < 12; idx++) pair_commands(idx);
  u_host.wait_all(20000);

  // two passes timed by the markers
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_EVT);
  u_host.reg_write(REG_AGE_TICK, 1);
  watch_markers(2);
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);

  // hit bit through the commands
  for (int idx = 0; idx < 12; idx++) begin
    int unsigned hit_rule;
    int unsigned idle_rule;
    longint hit_at;
    longint idle_at;
    hit_rule = pairs[2*idx].rule_id;
    idle_rule = pairs[2*idx+1].rule_id;
    hit_at = event_at.exists(hit_rule) && event_at[hit_rule].size() == 1 ? event_at[hit_rule][0] :
        -1;
    idle_at = event_at.exists(idle_rule) && event_at[idle_rule].size() == 1 ?
        event_at[idle_rule][0] : -1;
    if (pair_cleared[idx]) begin
      check(hit_at >= 0 && idle_at >= 0 && hit_at - idle_at < longint'(RULE_IDS) &&
                idle_at - hit_at < longint'(RULE_IDS), $sformatf(
            "rule %0d hit then given %s: reported at %0d, its idle partner at %0d, same pass expected",
            hit_rule, pair_name[idx], hit_at, idle_at));
    end else begin
      check(hit_at >= 0 && idle_at >= 0 && hit_at - idle_at >= longint'(RULE_IDS), $sformatf(
            {"rule %0d hit then given %s: reported at %0d, its idle partner at %0d, one pass ",
             "later expected"}, hit_rule, pair_name[idx], hit_at, idle_at));
    end
  end

  // deletes across the visit of each marker
  for (int pass = 0; pass < int'(race_passes); pass++) begin
    int order[$];
    for (int idx = 0; idx < int'(count); idx++) order.push_back(idx);
    order.sort() with (event_at[markers[item].rule_id][1]);
    foreach (order[rank]) begin
      int pick;
      longint first;
      longint second;
      longint predicted;
      int offset;
      pick = order[rank];
      first = event_at[markers[pick].rule_id][0];
      second = event_at[markers[pick].rule_id][1];
      predicted = second + (pass + 1) * (second - first);
      offset = 20 - (rank * 120 + pass * 60) / (int'(count) - 1);
      delete_race(pick, predicted, offset);
    end
  end
  u_host.reg_write(REG_AGE_TICK, 0);
  note($sformatf("deletes around a visit: %0d with the event first, %0d without event, %0d skipped",
                 race_outcomes[0], race_outcomes[1], race_outcomes[2]));
  note($sformatf({"deletes around a visit: %0d events first seen in the snapshot of the ",
                  "completion, snapshots at most %0d cycles apart"}, race_outcomes[3], widest_gap));
  check(race_outcomes[0] != 0 && race_outcomes[1] != 0 && race_outcomes[2] <= count / 4,
        $sformatf("deletes around a visit: %0d with the event, %0d without, %0d skipped",
                  race_outcomes[0], race_outcomes[1], race_outcomes[2]));
endtask
