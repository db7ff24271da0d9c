// =============================================================================
// tb_fce_nic_spec_regs.svh : specification trace tests, registers and queues
// =============================================================================

localparam logic [1:0] AXI_OKAY = 2'b00;
localparam logic [1:0] AXI_SLVERR = 2'b10;
localparam int unsigned RECORD_HEADER = 128;
localparam int unsigned RECORD_BYTES = 128;
localparam int unsigned LONG_PERIOD = 65535;
localparam int unsigned RESET_BURST = 8;
localparam int unsigned COMMAND_FIFO = 8;
localparam int unsigned EVENT_ENTRIES = 16;
localparam logic [31:0] STATUS_BUSY_MASK = 32'h0000_0004;
localparam logic [31:0] STATUS_FULL_MASK = 32'h0000_0002;
localparam logic [31:0] STATUS_CPL_MASK = 32'h0000_1F00;

// falls of irq_o, as irq_rises holds its rises
longint irq_falls[$];
logic irq_previous = 1'b0;

always @(posedge clk) begin
  if (!irq && irq_previous) irq_falls.push_back(cycle);
  irq_previous = irq;
end

// one STATUS read, a snapshot of both queue levels
typedef struct {
  longint      accepted;
  longint      done;
  int unsigned cpl_level;
  int unsigned evt_level;
} snapshot_t;

// spare cycles of each timed rise against its latest cycle
int rise_slack[$];

// first rise of irq_o from a cycle on, -1 if none
function automatic longint rise_from(longint from);
  foreach (irq_rises[idx]) if (irq_rises[idx] >= from) return irq_rises[idx];
  return -1;
endfunction

// Snapshots taken with the event queue empty at the start, no pop among
// them and only the evt cause enabled. When a snapshot first shows an
// entry, irq_o must rise between the accept of the read before it and two
// cycles after its response, stay low until then and stay high after.
function automatic void check_event_rise(const ref snapshot_t shots[$], input longint quiet_from,
                                         input logic quiet_irq, input string what);
  longint rise;
  longint fell;
  for (int idx = 1; idx < shots.size(); idx++) begin
    if (shots[idx-1].evt_level != 0) return;
    if (shots[idx].evt_level == 0) continue;
    rise = rise_from(quiet_from);
    check(!quiet_irq && rise >= shots[idx-1].accepted && rise <= shots[idx].done + IRQ_DELAY,
          $sformatf(
          "%s: irq_o %0d from %0d, rose in %0d, queue read empty from %0d and holding %0d in %0d",
          what,
          quiet_irq,
          quiet_from,
          rise,
          shots[idx-1].accepted,
          shots[idx].evt_level,
          shots[idx].done
          ));
    fell = -1;
    foreach (irq_falls[fall]) begin
      if (irq_falls[fall] > rise && irq_falls[fall] <= shots[shots.size()-1].done) begin
        fell = irq_falls[fall];
      end
    end
    check(fell < 0, $sformatf("%s: irq_o fell in %0d with the event queue not empty", what, fell));
    rise_slack.push_back(int'(shots[idx].done + IRQ_DELAY - rise));
    return;
  end
endfunction

// =============================================================================
// Shared helpers
// =============================================================================
// a miss frame whose first beat comes in a given cycle
function automatic inv_frame timed_miss(int unsigned port, longint at_cycle, int unsigned length);
  inv_frame_spec_t spec;
  inv_frame frame;
  spec = random_flow(0);
  spec.length = int'(length);
  frame = make_frame(port, spec);
  frame.burst = 1'b1;
  frame.not_before = at_cycle;
  return frame;
endfunction

// an exception record holding the frame's leading bytes has left on exc
function automatic bit record_seen(inv_frame frame);
  int unsigned length;
  length = (frame.data.size() < RECORD_BYTES) ? frame.data.size() : RECORD_BYTES;
  foreach (u_exc.frames[idx]) begin
    bit same;
    if (u_exc.frames[idx].data.size() != RECORD_HEADER + length) continue;
    same = 1'b1;
    for (int unsigned pos = 0; pos < length; pos++) begin
      if (u_exc.frames[idx].data[RECORD_HEADER+pos] != frame.data[pos]) same = 1'b0;
    end
    if (same) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic int unsigned count_set(bit flags[$]);
  int unsigned count;
  count = 0;
  foreach (flags[idx]) count += flags[idx];
  return count;
endfunction

// the first count flags are set
function automatic bit leading_set(bit flags[$], int unsigned count);
  for (int unsigned idx = 0; idx < count; idx++) begin
    if (idx >= flags.size() || !flags[idx]) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic string flag_text(bit flags[$]);
  string text;
  text = "";
  foreach (flags[idx]) text = {text, flags[idx] ? "1" : "0"};
  return text;
endfunction

// misses on one port, spacing cycles apart, and which of them raised a record
task automatic miss_train(input int unsigned port, input int unsigned count,
                          input int unsigned spacing, output bit seen[$]);
  inv_frame train[$];
  longint   base;
  base = cycle + 20;
  for (int idx = 0; idx < int'(count); idx++) begin
    train.push_back(timed_miss(port, base + longint'(idx) * spacing, 60));
    send_frame(train[idx]);
  end
  wait_sources();
  repeat (200) @(posedge clk);
  seen.delete();
  foreach (train[idx]) seen.push_back(record_seen(train[idx]));
endtask

task automatic all_sinks_ready();
  u_tx0.set_ready_percent(100);
  u_tx1.set_ready_percent(100);
  u_exc.set_ready_percent(100);
endtask

// a write whose response comes in a given cycle, from the write latency
// measured on the idle bus
task automatic write_done_at(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                             input longint done_at, input longint latency, input string what);
  inv_bus_req req;
  u_host.u_master.write_from(addr, data, done_at - latency, req);
  check(req.done == done_at && req.resp == AXI_OKAY, $sformatf(
        "%s: write response in cycle %0d with %0d, %0d planned", what, req.done, req.resp, done_at
        ));
endtask

task automatic write_latency(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                             output longint latency);
  inv_bus_req req;
  u_host.u_master.write_from(addr, data, cycle + 4, req);
  latency = req.done - req.offered;
endtask

// =============================================================================
// spec_tokens
// =============================================================================
localparam logic [31:0] SINGLE_TOKEN = {12'h0, 4'd1, 16'(LONG_PERIOD)};
localparam logic [31:0] DOUBLE_TOKEN = {12'h0, 4'd2, 16'(LONG_PERIOD)};
localparam int COLLIDE_FIRST = -8;
localparam int COLLIDE_LAST = 12;
// a 60-byte miss completes 38 cycles after its first beat and offers its
// one-beat record RECORD_OFFER cycles after it
localparam int unsigned RECORD_OFFER = 40;

task automatic test_spec_tokens();
  bit seen[$];
  bit taken[$];
  int unsigned accepted;
  int unsigned bursts[$];
  int unsigned periods[$];
  longint latency;
  int step;
  int refused_from;
  start_up();
  all_sinks_ready();

  // Reset fills the buckets. No TOKEN_CFG write has come since the reset, so
  // port 0 runs at the reset value, 8 tokens and one more every 16 cycles.
  // Ten records in ten cycles take the 8 tokens and at most one gain.
  miss_train(0, 10, 1, seen);
  accepted = count_set(seen);
  check(leading_set(seen, RESET_BURST) && accepted <= RESET_BURST + 1, $sformatf(
        "records of 10 misses in 10 cycles after reset: %s, the first %0d expected",
        flag_text(
            seen
        ),
        RESET_BURST
        ));
  note($sformatf("after reset: %0d of 10 records sent", accepted));
  settle();

  // token_period 0 acts as 1: a bucket of one token gains it back in the
  // next cycle, so misses in every cycle all send their records. Period 2
  // shows the train tells the two apart.
  periods = '{0, 1, 2};
  foreach (periods[idx]) begin
    set_tokens(0, periods[idx], 1);
    tokens_ample[0] = 1'b0;
    miss_train(0, 8, 1, seen);
    accepted = count_set(seen);
    if (periods[idx] <= 1) begin
      check(accepted == 8, $sformatf(
            "token_period %0d, burst 1: records %s of 8 misses in 8 cycles, all expected",
            periods[idx],
            flag_text(
                seen
            )
            ));
    end else begin
      check(accepted <= 5, $sformatf(
            "token_period 2, burst 1: %0d of 8 records in 8 cycles, at most 5 expected", accepted));
    end
    note($sformatf("token_period %0d: records %s", periods[idx], flag_text(seen)));
  end

  // token_burst above 8 acts as 8; 5 shows the count follows the burst
  bursts = '{5, 8, 9, 12, 15};
  foreach (bursts[idx]) begin
    int unsigned expected;
    expected = (bursts[idx] > 8) ? 8 : bursts[idx];
    set_tokens(0, LONG_PERIOD, bursts[idx]);
    tokens_ample[0] = 1'b0;
    miss_train(0, 12, 2, seen);
    accepted = count_set(seen);
    check(leading_set(seen, expected) && accepted == expected, $sformatf(
          "token_burst %0d: records %s of 12 misses, the first %0d expected",
          bursts[idx],
          flag_text(
              seen
          ),
          expected
          ));
  end
  settle();

  // TOKEN_CFG0 write against a record of port 0. The bucket holds one token
  // and is empty before each step. The record is offered RECORD_OFFER
  // cycles after its frame's first beat, and the write response is placed
  // from COLLIDE_FIRST to COLLIDE_LAST cycles after that, so one step puts
  // the write and the record in one cycle. Whichever comes first, exactly
  // one of the probe and the next miss takes the refilled token. A write
  // that has answered has taken effect, so the probe must take it whenever
  // the response is no later than its offer.
  set_tokens(0, LONG_PERIOD, 1);
  tokens_ample[0] = 1'b0;
  write_latency(REG_TOKEN_CFG0, SINGLE_TOKEN, latency);
  miss_train(0, 1, 1, seen);
  check(seen[0], "a full bucket of one refused its record");
  for (step = COLLIDE_FIRST; step <= COLLIDE_LAST; step++) begin
    inv_frame probe;
    inv_frame later [2];
    longint   first;
    longint   offer;
    first = cycle + 40;
    offer = first + RECORD_OFFER;
    probe = timed_miss(0, first, 60);
    send_frame(probe);
    write_done_at(REG_TOKEN_CFG0, SINGLE_TOKEN, offer + step, latency, $sformatf(
                  "TOKEN_CFG0 at step %0d", step));
    later[0] = timed_miss(0, cycle + 10, 60);
    later[1] = timed_miss(0, cycle + 16, 60);
    send_frame(later[0]);
    send_frame(later[1]);
    wait_sources();
    repeat (150) @(posedge clk);
    check(probe.first_cycle == first, $sformatf(
          "probe frame started in cycle %0d, %0d planned", probe.first_cycle, first));
    check(record_seen(probe) != record_seen(later[0]) && !record_seen(later[1]), $sformatf(
          "write %0d cycles after the record offer: records of probe %0d, next %0d, last %0d",
          step,
          record_seen(
              probe
          ),
          record_seen(
              later[0]
          ),
          record_seen(
              later[1]
          )
          ));
    taken.push_back(record_seen(probe));
  end

  // the probe takes the token up to one step and never after it
  refused_from = COLLIDE_LAST + 1;
  foreach (taken[idx]) begin
    if (!taken[idx] && refused_from > COLLIDE_LAST) refused_from = COLLIDE_FIRST + idx;
  end
  check(refused_from > 0 && refused_from <= COLLIDE_LAST, $sformatf(
        "probe records by write step %0d to %0d: %s, taken up to step 0 at least and refused later",
        COLLIDE_FIRST,
        COLLIDE_LAST,
        flag_text(
            taken
        )
        ));
  foreach (taken[idx]) begin
    check(taken[idx] == (COLLIDE_FIRST + idx < refused_from), $sformatf(
          "probe record at write step %0d is %0d, steps from %0d refuse it",
          COLLIDE_FIRST + idx,
          taken[idx],
          refused_from
          ));
  end
  note($sformatf(
       "TOKEN_CFG0 write against a record: probe refused from step %0d (%s)",
       refused_from,
       flag_text(
           taken
       )
       ));
  settle();

  // The same steps with a bucket of two that holds one token. The probe
  // always finds a token. Where the write comes first the probe takes one
  // of the refilled tokens and the next misses find one, otherwise they
  // find two. The write and the record meet in the same cycle at the same
  // step as above, so the write must come first at exactly the same steps.
  for (step = COLLIDE_FIRST; step <= COLLIDE_LAST; step++) begin
    inv_frame probe;
    inv_frame later[3];
    longint first;
    longint offer;
    int unsigned found;
    set_tokens(0, LONG_PERIOD, 2);
    tokens_ample[0] = 1'b0;
    miss_train(0, 1, 1, seen);
    check(seen[0], "a full bucket of two refused its record");
    first = cycle + 40;
    offer = first + RECORD_OFFER;
    probe = timed_miss(0, first, 60);
    send_frame(probe);
    write_done_at(REG_TOKEN_CFG0, DOUBLE_TOKEN, offer + step, latency, $sformatf(
                  "TOKEN_CFG0 at step %0d", step));
    for (int idx = 0; idx < 3; idx++) begin
      later[idx] = timed_miss(0, cycle + 10 + 6 * idx, 60);
      send_frame(later[idx]);
    end
    wait_sources();
    repeat (150) @(posedge clk);
    found = 0;
    foreach (later[idx]) found += record_seen(later[idx]);
    check(record_seen(probe) && (found == 1 || found == 2), $sformatf(
          "write %0d cycles after the record offer, one token of two left: probe record %0d, %0d of 3 later records, 1 or 2 expected",
          step,
          record_seen(
              probe
          ),
          found
          ));
    check((found == 1) == taken[step-COLLIDE_FIRST], $sformatf(
          "write %0d cycles after the record offer: first with one token of two is %0d, with an empty bucket %0d",
          step,
          found == 1,
          taken[step-COLLIDE_FIRST]
          ));
  end
  settle();
endtask

// =============================================================================
// spec_register_order
// =============================================================================
localparam int unsigned ORDER_COMMANDS = 6;
localparam int MEET_FIRST = -3;
localparam int MEET_LAST = 3;
localparam int unsigned RESERVE_FRAMES = 24;

// a completion, read with the poller off, against its tag, opcode and status
task automatic expect_completion(input logic [15:0] tag, input logic [3:0] opcode,
                                 input inv_status_e status, input string what);
  logic [31:0] head;
  longint start;
  start = cycle;
  do u_host.reg_read(REG_CPL_HEAD, head); while (!head[0] && cycle - start < 4000);
  check(head == {tag, 4'h0, 4'(status), opcode, 4'h1}, $sformatf(
        "%s: CPL_HEAD %h, tag %h opcode %0d status %s expected",
        what,
        head,
        tag,
        opcode,
        status.name()
        ));
  u_host.reg_write(REG_CPL_POP, 32'h1);
endtask

typedef struct {
  longint      latency;
  logic [18:0] tuser;
  logic [7:0]  tdest;
  int unsigned length;
} reserve_out_t;

function automatic bit same_outputs(reserve_out_t left[$], reserve_out_t right[$]);
  if (left.size() != right.size()) return 1'b0;
  foreach (left[idx]) begin
    if (left[idx].latency != right[idx].latency || left[idx].tuser != right[idx].tuser ||
        left[idx].tdest != right[idx].tdest || left[idx].length != right[idx].length) begin
      return 1'b0;
    end
  end
  return 1'b1;
endfunction

task automatic test_spec_register_order();
  logic [31:0] value;
  start_up();
  setup_profiles();
  all_sinks_ready();

  // ---------------------------------------------------------------------------
  // Writes take effect in the order of their responses
  // ---------------------------------------------------------------------------
  // CMD_CTRL is rewritten right after each doorbell response. Each command
  // must carry the value written before its doorbell and none written after.
  u_host.poll_enable = 1'b0;
  begin
    logic [15:0] tags[ORDER_COMMANDS];
    logic [3:0] opcodes[ORDER_COMMANDS];
    for (int idx = 0; idx < ORDER_COMMANDS; idx++) begin
      tags[idx] = 16'(rng.next());
      opcodes[idx] = 4'(9 + idx % 7);
      u_host.reg_write(REG_CMD_CTRL, {tags[idx], 8'h00, 1'(idx), 3'(idx), opcodes[idx]});
      u_host.reg_write(REG_DOORBELL, 32'h1);
    end
    u_host.reg_write(REG_CMD_CTRL, 32'h0);
    for (int idx = 0; idx < ORDER_COMMANDS; idx++) begin
      expect_completion(tags[idx], opcodes[idx], ST_BAD_ARG, $sformatf(
                        "command %0d staged right after the previous doorbell", idx));
    end
  end
  u_host.forget();
  u_host.poll_enable = 1'b1;

  // the later of two back-to-back writes holds, on every register it acts on
  u_host.reg_write(REG_IRQ_ENABLE, 32'h7);
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);
  reg_check(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after 7 then 0");
  set_miss_cfg(1'b0, 8'd3, 1'b1, 8'd4);
  set_miss_cfg(1'b1, 8'd7, 1'b0, 8'd9);
  set_tokens(1, 8, 0);
  set_tokens(1, TOKEN_ROOM_PERIOD, 8);
  for (int port = 0; port < 2; port++) begin
    for (int idx = 0; idx < 6; idx++) send_frame(timed_miss(port, cycle + 20 + 8 * idx, 60));
  end
  settle();
  set_miss_cfg(1'b1, 8'd0, 1'b1, 8'd0);

  // ---------------------------------------------------------------------------
  // A read and a write of one register in one cycle
  // ---------------------------------------------------------------------------
  // The read is offered from MEET_FIRST to MEET_LAST cycles after the write,
  // so some reads are accepted in the cycle of the write. Every read returns
  // the old or the new value, the old one when it ends before the write is
  // accepted and the new one when it starts after the write response.
  u_host.poll_enable = 1'b0;
  begin
    logic [ADDR_W-1:0] targets[$];
    int unsigned same_cycle;
    int unsigned same_old;
    int unsigned same_new;
    logic [31:0] widths[$];
    targets = '{
        REG_CMD_SEED,
        REG_CMD_KEY0,
        REG_CMD_ACT0 + 12'hC,
        REG_IRQ_ENABLE,
        REG_TOKEN_CFG1,
        REG_MISS_CFG,
        REG_AGE_TICK
    };
    widths = '{
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h0000_0007,
        32'h000F_FFFF,
        32'h01FF_01FF,
        32'hFFFF_FFFF
    };
    same_cycle = 0;
    same_old = 0;
    same_new = 0;
    foreach (targets[target]) begin
      logic [31:0] fields;
      fields = widths[target];
      for (int offset = MEET_FIRST; offset <= MEET_LAST; offset++) begin
        inv_bus_req write_req;
        inv_bus_req read_req;
        logic [31:0] old_value;
        logic [31:0] new_value;
        longint start;
        old_value = rng.next() & fields;
        new_value = ~old_value & fields;
        u_host.reg_write(targets[target], old_value);
        start = cycle + 8;
        fork
          u_host.u_master.write_from(targets[target], new_value, start, write_req);
          u_host.u_master.read_from(targets[target], start + offset, read_req);
        join
        check(
            read_req.resp == AXI_OKAY && (read_req.data == old_value || read_req.data == new_value),
            $sformatf(
            "read of %h offered %0d cycles after a write of %h over %h: %h",
            targets[target],
            offset,
            new_value,
            old_value,
            read_req.data
            ));
        if (read_req.done < write_req.accepted) begin
          check(read_req.data == old_value, $sformatf(
                "read of %h ended before the write: %h, old value %h",
                targets[target],
                read_req.data,
                old_value
                ));
        end
        if (read_req.accepted > write_req.done) begin
          check(read_req.data == new_value, $sformatf(
                "read of %h accepted after the write response: %h, new value %h",
                targets[target],
                read_req.data,
                new_value
                ));
        end
        if (read_req.accepted == write_req.accepted) begin
          same_cycle++;
          if (read_req.data == old_value) same_old++;
          if (read_req.data == new_value) same_new++;
        end
        reg_check(targets[target], new_value, "register after a read in the cycle of its write");
      end
    end
    check(same_cycle > 0, "no read was accepted in the cycle of a write to its register");
    note($sformatf(
         "read and write in one cycle: %0d cases, %0d old and %0d new values",
         same_cycle,
         same_old,
         same_new
         ));
  end
  u_host.reg_write(REG_AGE_TICK, 32'h0);
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);
  set_tokens(1, TOKEN_ROOM_PERIOD, 8);
  u_host.reg_write(REG_MISS_CFG, 32'h0100_0100);
  u_host.forget();
  u_host.poll_enable = 1'b1;

  // ---------------------------------------------------------------------------
  // RESERVE has no effect in the nic
  // ---------------------------------------------------------------------------
  // The same commands and frames, on the same cycle plan, at five values of
  // RESERVE. Cut-through frames must leave PASS_LATENCY after they came in,
  // and outputs, records and command results must match the first run.
  begin
    int unsigned values[$];
    inv_frame_spec_t hot;
    inv_frame_spec_t specs[RESERVE_FRAMES];
    reserve_out_t first_run[2][$];
    int unsigned first_records;
    longint unsigned first_packets;
    int unsigned rule_id;
    values = '{3, 0, 1, 2, 15};
    hot = random_flow(0);
    rule_id = alloc_rule();
    for (int idx = 0; idx < RESERVE_FRAMES; idx++) begin
      int unsigned lengths[6];
      lengths = '{60, 64, 65, 128, 200, 300};
      specs[idx] = (idx % 3 == 0) ? random_flow(0) : hot;
      specs[idx].length = int'(lengths[rng.below(6)]);
    end
    set_tokens(0, TOKEN_ROOM_PERIOD, 8);
    set_tokens(1, TOKEN_ROOM_PERIOD, 8);
    check_latency = 1'b1;
    foreach (values[run]) begin
      inv_frame sent[2][$];
      reserve_out_t outs[2][$];
      inv_cmd_rec rec;
      inv_cmd_t cmd;
      int unsigned records;
      longint unsigned packets;
      longint unsigned bytes;
      longint at;
      u_host.reg_write(REG_RESERVE, values[run]);
      reg_check(REG_RESERVE, values[run], "RESERVE");
      exact_insert(0, key_of(hot, 0), rule_id, 300, forward_to(12), 0, rec);
      u_host.wait_done(rec, 5000);
      check(rec.status == ST_OK, $sformatf("RESERVE %0d: insert %s", values[run], rec.status.name()
            ));

      // frames within line rate on both ports, on one plan
      at = cycle + 20;
      for (int idx = 0; idx < RESERVE_FRAMES; idx++) begin
        for (int port = 0; port < 2; port++) begin
          inv_frame frame;
          frame = make_frame(port, specs[idx]);
          frame.burst = 1'b1;
          frame.not_before = at;
          send_frame(frame);
          sent[port].push_back(frame);
        end
        at += longint'((specs[idx].length + 24) * 36 / 1000) + 2;
      end
      wait_sources();
      repeat (300) @(posedge clk);
      records = 0;
      for (int port = 0; port < 2; port++) begin
        inv_out_frame got[$];
        got = (port == 0) ? u_tx0.frames : u_tx1.frames;
        check(got.size() == RESERVE_FRAMES, $sformatf(
              "RESERVE %0d: %0d frames out of port %0d, %0d sent",
              values[run],
              got.size(),
              port,
              RESERVE_FRAMES
              ));
        foreach (got[idx]) begin
          if (idx < RESERVE_FRAMES) begin
            outs[port].push_back('{latency: got[idx].first_cycle - sent[port][idx].first_cycle,
                                 tuser: got[idx].tuser, tdest: got[idx].tdest,
                                 length: got[idx].data.size()});
          end
        end
        foreach (sent[port][idx]) records += record_seen(sent[port][idx]);
      end
      stats_read(rule_id, 1'b0, rec);
      packets = rec.data0;
      bytes = rec.data1;
      cmd = blank_cmd(CMD_EXACT_DELETE);
      cmd.bank = 0;
      cmd.key = key_of(hot, 0);
      u_host.run_expect(cmd, ST_OK, rec);
      settle();
      if (run == 0) begin
        first_run = outs;
        first_records = records;
        first_packets = packets;
      end else begin
        for (int port = 0; port < 2; port++) begin
          check(same_outputs(outs[port], first_run[port]), $sformatf(
                "RESERVE %0d: port %0d outputs differ from those at RESERVE %0d",
                values[run],
                port,
                values[0]
                ));
        end
        check(records == first_records && packets == first_packets, $sformatf(
              "RESERVE %0d: %0d records and %0d packets counted, %0d and %0d at RESERVE %0d",
              values[run],
              records,
              packets,
              first_records,
              first_packets,
              values[0]
              ));
      end
    end
    check_latency = 1'b0;
    u_host.reg_write(REG_RESERVE, 32'h3);
  end

  settle();
endtask

// =============================================================================
// spec_counter_wrap
// =============================================================================
// The counters are preloaded near 0xFFFFFFFF by hierarchical name, because
// 2^32 events take too long to simulate, and then counted across the wrap
// with real doorbells, events and frames. The preload is written between
// clock edges with the block idle, so no increment is lost to it.
localparam int unsigned HOLD_SPAN = 1500;
localparam int unsigned HOLD_QUEUE = 5;

// The held frame of port 0 breaks rule 1, so its key is not specified. With
// only its own forwarding rule installed and misses delivered, it must still
// be counted once, as a hit, a miss or late, and leave whole with the tuser
// and tdest of that outcome or not at all. A miss sends one record with its
// leading bytes, whatever key the record carries. Its outputs and counts are
// then handed to the scoreboard.
task automatic held_outcome(input inv_frame frame, input int unsigned rule_id,
                            input logic [31:0] start_counts[NUM_COUNTERS]);
  logic [31:0] after[NUM_COUNTERS];
  logic [31:0] moved[NUM_COUNTERS];
  inv_out_frame outs[$];
  int unsigned records;
  bit hit;
  bit miss;
  u_host.read_counters(0, after);
  foreach (after[idx]) moved[idx] = after[idx] - start_counts[idx];
  outs = u_tx0.frames;
  u_tx0.frames.delete();
  records = u_exc.frames.size();
  hit = (moved[C_HITS] == 1);
  miss = (moved[C_MISSES] == 1);
  check(frame.sent && moved[C_FRAMES_IN] == 1 && moved[C_BYTES_IN] == frame.data.size() &&
            moved[C_HITS] + moved[C_MISSES] + moved[C_LATE] == 1,
        $sformatf("held frame: FRAMES_IN +%0d, BYTES_IN +%0d, HITS +%0d, MISSES +%0d, DROP_LATE +%0d",
                  moved[C_FRAMES_IN], moved[C_BYTES_IN], moved[C_HITS], moved[C_MISSES],
                  moved[C_LATE]));
  for (int idx = C_RUNT; idx <= C_EDIT_HOST; idx++) begin
    if (idx == C_LATE || idx == C_EXC_SENT) continue;
    check(moved[idx] == 0, $sformatf("held frame: %s moved by %0d", counter_name(idx), moved[idx]));
  end
  check(outs.size() == ((hit || miss) ? 1 : 0) && records == (miss ? 1 : 0) &&
            moved[C_EXC_SENT] == records,
        $sformatf("held frame: %0d frames on tx and %0d records (EXC_SENT +%0d), hit %0d miss %0d",
                  outs.size(), records, moved[C_EXC_SENT], hit, miss));
  if (outs.size() == 1 && (hit || miss)) begin
    logic [TUSER_W-1:0] tuser;
    logic [QUEUE_W-1:0] queue;
    tuser = '0;
    queue = port_cfg[0].miss_queue;
    if (hit) begin
      tuser = {1'b1, RULE_ID_W'(rule_id)};
      queue = QUEUE_W'(HOLD_QUEUE);
    end
    check(first_difference(frame.data, outs[0].data) < 0 && outs[0].tuser == tuser &&
              outs[0].tdest == queue,
          $sformatf("held frame, %s: left with len %0d tuser %h tdest %0d", hit ? "hit" : "miss",
                    outs[0].data.size(), outs[0].tuser, outs[0].tdest));
  end
  if (records == 1) check(record_seen(frame), "held frame: the record misses its leading bytes");
  u_exc.frames.delete();
  note($sformatf("held frame: %s", hit ? "hit" : miss ? "miss" : "late"));

  for (int idx = 0; idx < C_EXC_SENT; idx++) begin
    exp_low[0][idx]  += moved[idx];
    exp_high[0][idx] += moved[idx];
  end
  tx_total[0]  += outs.size();
  exc_total[0] += records;
  rec_low[0]   += records;
  rec_high[0]  += records;
endtask

task automatic preload_counter(input int unsigned port, input int unsigned index,
                               input logic [31:0] value);
`ifndef INV_GATE_NETLIST
  u_dut.u_ctrl.u_counters.count_q[port][index] = value;
`else
  fail("port counter preload needs the RTL hierarchy");
`endif
endtask

// Preload counter index of port with 2^32 - headroom, so it wraps after
// headroom increments, and shift the scoreboard by as much. The identities
// of check_counters are kept when the headrooms obey them too.
task automatic wrap_counter(input int unsigned port, input int unsigned index,
                            input longint headroom, input longint present);
  longint shift;
  shift = present + headroom;
  preload_counter(port, index, 32'(64'h1_0000_0000 - headroom));
  if (index < C_EXC_SENT) begin
    exp_low[port][index] -= shift;
    exp_high[port][index] -= shift;
  end
  case (index)
    C_HITS, C_MISSES: tx_total[port] -= shift;
    C_ACTION, C_TTL, C_MISS_DROP, C_OUT_FULL: tx_total[port] += shift;
    C_EXC_SENT: begin
      exc_total[port] -= shift;
      rec_low[port] -= shift;
      rec_high[port] -= shift;
    end
    C_EXC_REF: begin
      rec_low[port] -= shift;
      rec_high[port] -= shift;
    end
    default: ;
  endcase
endtask

// Counters of a group on both ports preloaded one increment short of the
// wrap, and BYTES_IN 100 bytes short. The scoreboard must be settled and
// exact.
task automatic preload_group(input int unsigned group[$]);
  logic [31:0] present[2][NUM_COUNTERS];
  for (int port = 0; port < 2; port++) begin
    u_host.read_counters(port, present[port]);
    for (int idx = 0; idx < C_EXC_SENT; idx++) begin
      check(
          exp_low[port][idx] == exp_high[port][idx] &&
            longint'(present[port][idx]) == exp_low[port][idx],
          $sformatf(
          "port %0d %s = %0d before the preload, model %0d..%0d",
          port,
          counter_name(
              idx
          ),
          present[port][idx],
          exp_low[port][idx],
          exp_high[port][idx]
          ));
    end
    check(
        longint'(present[port][C_EXC_SENT]) == exc_total[port] && rec_low[port] == rec_high[port] &&
          longint'(present[port][C_EXC_SENT]) + present[port][C_EXC_REF] == rec_low[port],
        $sformatf(
        "port %0d EXC_SENT %0d EXC_REFUSED %0d before the preload, %0d sent of %0d..%0d",
        port,
        present[port][C_EXC_SENT],
        present[port][C_EXC_REF],
        exc_total[port],
        rec_low[port],
        rec_high[port]
        ));
  end
  @(negedge clk);
  for (int port = 0; port < 2; port++) begin
    longint ingress_shift;
    ingress_shift = 0;
    foreach (group[idx]) begin
      wrap_counter(port, group[idx], 1, present[port][group[idx]]);
      if (group[idx] inside {C_HITS, C_MISSES, C_RUNT, C_MAC_ERR, C_OVERSIZE, C_NOT_READY, C_LATE})
      begin
        ingress_shift += longint'(present[port][group[idx]]) + 1;
      end
    end
    // FRAMES_IN moves by the shifts of its terms, so it wraps only when they
    // are first preloaded
    if (ingress_shift != 0) begin
      wrap_counter(port, C_FRAMES_IN, ingress_shift - present[port][C_FRAMES_IN],
                   present[port][C_FRAMES_IN]);
    end
    wrap_counter(port, C_BYTES_IN, 100, present[port][C_BYTES_IN]);
  end
endtask

task automatic test_spec_counter_wrap();
  inv_frame_spec_t hold_spec;
  inv_frame held;
  inv_cmd_rec delete_rec;
  inv_cmd_rec rec;
  inv_cmd_t cmd;
  logic [31:0] value;
  logic [1:0] resp;
  int unsigned hold_slot;
  int unsigned hold_rule;
  int unsigned accepted;
  logic [31:0] hold_counts[NUM_COUNTERS];
  start_up();
  setup_profiles();
  all_sinks_ready();

  // ---------------------------------------------------------------------------
  // The executing command is not one of the 8 FIFO entries
  // ---------------------------------------------------------------------------
  // A TCAM_DELETE completes only after drain, and drain waits for a frame
  // still on rx. A frame of the deleted rule has its last beat held back
  // HOLD_SPAN cycles, so the delete executes throughout while NOPs are rung.
  // That beat breaks rule 1 of the stream rules, so the frame is kept out of
  // the scoreboard and checked by held_outcome.
  hold_spec = random_flow(0);
  hold_spec.length = 200;
  hold_slot = alloc_slot();
  hold_rule = alloc_rule();
  begin
    inv_key_t mask;
    mask = full_mask();
    mask.in_port = '0;
    tcam_write(hold_slot, key_of(hold_spec, 0), mask, hold_rule, 50, forward_to(HOLD_QUEUE), 1'b0,
               0, rec);
    u_host.wait_done(rec, 5000);
  end
  u_host.read_counters(0, hold_counts);
  held = make_frame(0, hold_spec);
  held.burst = 1'b1;
  held.beat_at = '{1, 2, HOLD_SPAN};
  u_rx0.send(held);
  while (held.first_cycle < 0) @(posedge clk);
  repeat (HEAD_COMPLETION + 16) @(posedge clk);
  cmd = blank_cmd(CMD_TCAM_DELETE);
  cmd.slot = TSLOT_W'(hold_slot);
  u_host.issue(cmd, delete_rec, resp);
  check(resp == AXI_OKAY, "doorbell of the held delete refused");
  repeat (100) @(posedge clk);
  u_host.reg_read(REG_STATUS, value);
  check((value & (STATUS_BUSY_MASK | STATUS_FULL_MASK | STATUS_CPL_MASK)) == STATUS_BUSY_MASK,
        $sformatf("STATUS %h with the delete waiting for drain, busy only expected", value));
  accepted = 1;
  for (int idx = 0; idx <= int'(COMMAND_FIFO); idx++) begin
    u_host.issue(blank_cmd(CMD_NOP), rec, resp);
    if (resp == AXI_OKAY) accepted++;
    u_host.reg_read(REG_STATUS, value);
    if (idx < int'(COMMAND_FIFO)) begin
      check(resp == AXI_OKAY && value[STATUS_CMD_FULL] == (idx == int'(COMMAND_FIFO) - 1),
            $sformatf(
            "NOP %0d behind the executing delete: response %0d, STATUS %h", idx + 1, resp, value));
    end else begin
      check(resp == AXI_SLVERR, $sformatf(
            "doorbell with 1 command executing and 8 queued: response %0d, SLVERR expected", resp));
    end
    check((value & STATUS_CPL_MASK) == 0 && held.last_cycle < 0, $sformatf(
          "delete completed or held frame ended while NOP %0d was rung (STATUS %h)", idx + 1, value
          ));
  end
  check(accepted == COMMAND_FIFO + 1, $sformatf(
        "%0d doorbells accepted with the delete held, 9 expected", accepted));
  reg_check(REG_DB_REFUSED, 32'h1, "DB_REFUSED after the refused doorbell");
  reg_check(REG_ERROR, 32'h1, "ERROR.doorbell_full after the refused doorbell");

  // DB_REFUSED across the wrap, preloaded by hierarchical name
  @(negedge clk);
`ifndef INV_GATE_NETLIST
  u_dut.u_ctrl.u_regs.db_refused_q = 32'hFFFF_FFFE;
`else
  fail("DB_REFUSED preload needs the RTL hierarchy");
`endif
  for (int idx = 0; idx < 3; idx++) begin
    logic [31:0] want;
    want = 32'hFFFF_FFFF + 32'(idx);
    u_host.issue(blank_cmd(CMD_NOP), rec, resp);
    check(resp == AXI_SLVERR, $sformatf("doorbell %0d with the FIFO full: response %0d", idx, resp
          ));
    reg_check(REG_DB_REFUSED, want, "DB_REFUSED counting across the wrap");
  end
  check(held.last_cycle < 0 && !delete_rec.done, "the held delete ended before the refusals");
  u_host.wait_all(20000);
  check(
      delete_rec.done && delete_rec.status == ST_OK &&
        delete_rec.done_cycle >= held.last_cycle + TAIL_COMPLETION,
      $sformatf(
      "held delete: %s, read in %0d, frame ended in %0d",
      delete_rec.status.name(),
      delete_rec.done_cycle,
      held.last_cycle
      ));
  u_host.reg_write(REG_ERROR, 32'h1);
  drain();
  held_outcome(held, hold_rule, hold_counts);
  settle();

  // ---------------------------------------------------------------------------
  // Port counters across the wrap
  // ---------------------------------------------------------------------------
  // Before each group of frames, the counters it drives are preloaded to
  // wrap after one increment, BYTES_IN after 100 bytes and FRAMES_IN after
  // as many frames as the preloaded ingress outcomes, so the identities of
  // check_counters still hold. Every group gives each of its counters at
  // least one increment on both ports, and DROP_NOT_READY wraps in
  // spec_reset_sweep.
  begin
    inv_frame_spec_t plain;
    inv_frame_spec_t dropped;
    inv_frame_spec_t expiring;
    inv_action_t action;
    inv_key_t mask;
    int unsigned group[$];
    int unsigned wrapped[$];
    mask = full_mask();
    mask.in_port = '0;
    plain = random_flow(0);
    plain.length = 60;
    dropped = random_flow(0);
    expiring = random_flow(0);
    expiring.ttl = 8'd1;
    tcam_write(alloc_slot(), key_of(plain, 0), mask, alloc_rule(), 60, forward_to(21), 1'b0, 0,
               rec);
    action = forward_to(22);
    action.kind = ACT_DROP;
    tcam_write(alloc_slot(), key_of(dropped, 0), mask, alloc_rule(), 60, action, 1'b0, 0, rec);
    action = forward_to(23);
    action.dec_ttl = 1'b1;
    tcam_write(alloc_slot(), key_of(expiring, 0), mask, alloc_rule(), 60, action, 1'b0, 0, rec);
    u_host.wait_all(10000);
    set_miss_cfg(1'b0, 8'd0, 1'b0, 8'd0);
    for (int port = 0; port < 2; port++) begin
      set_tokens(port, LONG_PERIOD, 1);
      tokens_ample[port] = 1'b0;
    end
    settle();

    // hits, drops by action and TTL, misses dropped by policy, the three
    // ingress drops, and one record token for four records
    group = '{
        C_HITS,
        C_MISSES,
        C_RUNT,
        C_MAC_ERR,
        C_OVERSIZE,
        C_ACTION,
        C_TTL,
        C_MISS_DROP,
        C_EXC_SENT,
        C_EXC_REF
    };
    preload_group(group);
    wrapped = group;
    for (int port = 0; port < 2; port++) begin
      inv_frame frame;
      for (int idx = 0; idx < 2; idx++) begin
        send_frame(make_frame(port, plain));
        send_frame(make_frame(port, dropped));
        send_frame(make_frame(port, expiring));
        send_frame(make_frame(port, random_flow(0)));
      end
      frame = make_frame(port, plain);
      frame.data = frame.data[0:58];
      send_frame(frame);
      frame = make_frame(port, plain);
      frame.mac_error = 1'b1;
      send_frame(frame);
      plain.length = 9300;
      send_frame(make_frame(port, plain));
      plain.length = 60;
    end
    settle();

    // output-full: with the sinks stopped, three store-and-forward frames
    // of 145 beats each are admitted into 512 beats and the fourth is not
    group = '{C_OUT_FULL};
    preload_group(group);
    wrapped.push_back(C_OUT_FULL);
    u_tx0.set_ready_percent(0);
    u_tx1.set_ready_percent(0);
    allow_out_full[0] = 1'b1;
    allow_out_full[1] = 1'b1;
    for (int port = 0; port < 2; port++) begin
      plain.length = 9000;
      for (int idx = 0; idx < 4; idx++) send_frame(make_frame(port, plain));
      plain.length = 60;
    end
    wait_sources();
    repeat (200) @(posedge clk);
    settle();
    allow_out_full[0] = 1'b0;
    allow_out_full[1] = 1'b0;

    // late: one-beat frames in every cycle of both ports
    group = '{C_LATE};
    preload_group(group);
    wrapped.push_back(C_LATE);
    allow_late[0] = 1'b1;
    allow_late[1] = 1'b1;
    for (int port = 0; port < 2; port++) begin
      for (int idx = 0; idx < 40; idx++) begin
        inv_frame frame;
        frame = make_frame(port, plain);
        frame.burst = 1'b1;
        send_frame(frame);
      end
    end
    settle();
    allow_late[0] = 1'b0;
    allow_late[1] = 1'b0;

    // every preloaded counter has wrapped to a small count
    wrapped.push_back(C_FRAMES_IN);
    wrapped.push_back(C_BYTES_IN);
    for (int port = 0; port < 2; port++) begin
      logic [31:0] after[NUM_COUNTERS];
      u_host.read_counters(port, after);
      foreach (wrapped[idx]) begin
        check(after[wrapped[idx]] < 32'h0001_0000, $sformatf(
              "port %0d %s = %h, wrapped to a small count expected",
              port,
              counter_name(
                  wrapped[idx]
              ),
              after[wrapped[idx]]
              ));
      end
    end
    set_miss_cfg(1'b1, 8'd0, 1'b1, 8'd0);
  end
endtask

// =============================================================================
// miss_cfg_flight
// =============================================================================
// MISS_CFG is rewritten every few dozen cycles while frames of both ports,
// most of them misses, are in flight. Each missed frame takes the policy in
// force when its result is taken, 38 cycles after its first beat, and the
// scoreboard decides it from the accept and the response of every write.
// On each port some misses must start under one policy and take their
// result under another, so the test tells that rule from one that uses the
// policy of the first beat or the last policy written.
localparam int unsigned FLIGHT_GAP_MIN = 12;
localparam int unsigned FLIGHT_GAP_SPAN = 60;

function automatic bit same_policy(inv_port_cfg_t left, inv_port_cfg_t right);
  return left.miss_to_queue == right.miss_to_queue && left.miss_queue == right.miss_queue;
endfunction

task automatic test_miss_cfg_flight();
  bit traffic_done;
  int unsigned writes;
  int unsigned moved[2];
  int unsigned open_policy[2];
  int unsigned missed[2];
  start_up();
  setup_profiles();
  install_flows(2 * NUM_BANKS, 1'b0, 25);
  all_sinks_ready();
  check_latency = 1'b1;

  traffic_done = 1'b0;
  writes = 0;
  fork
    begin
      offer_traffic(0, frames_or(800), '{60, 64, 65, 128, 300}, 75);
      offer_traffic(1, frames_or(800), '{60, 64, 65, 128, 300}, 75);
      wait_sources();
      traffic_done = 1'b1;
    end
    begin
      repeat (100) @(posedge clk);
      while (!traffic_done) begin
        set_miss_cfg(writes % 2 == 0, 8'(rng.below(256)), writes % 3 != 0, 8'(rng.below(256)));
        writes++;
        repeat (FLIGHT_GAP_MIN + rng.below(FLIGHT_GAP_SPAN)) @(posedge clk);
      end
    end
  join

  // misses whose policy changed between the first beat and the result
  moved = '{0, 0};
  open_policy = '{0, 0};
  missed = '{0, 0};
  for (int port = 0; port < 2; port++) begin
    foreach (frames[port][idx]) begin
      inv_frame frame;
      inv_port_cfg_t at_first[$];
      inv_port_cfg_t at_result[$];
      frame = frames[port][idx];
      if (frame.resync || model.lookup(frame_parse(frame).key, model.version) != null) continue;
      missed[port]++;
      miss_policies(port, frame.first_cycle, at_first);
      miss_policies(port, frame.first_cycle + HEAD_COMPLETION, at_result);
      if (at_result.size() > 1) open_policy[port]++;
      else if (!same_policy(at_first[0], at_result[0])) moved[port]++;
    end
  end
  settle();
  check_flow_stats();
  for (int port = 0; port < 2; port++) begin
    check(moved[port] > 0, $sformatf(
          "port %0d: no miss of %0d took its result under another policy than at its first beat",
          port, missed[port]));
    note($sformatf(
         "port %0d: %0d misses, %0d under a policy changed after the first beat, %0d during a write",
         port, missed[port], moved[port], open_policy[port]));
  end
  note($sformatf("%0d MISS_CFG writes under traffic", writes));
  set_miss_cfg(1'b1, 8'd0, 1'b1, 8'd0);
endtask

// =============================================================================
// spec_irq
// =============================================================================
localparam int CPL_FIRST = -12;
localparam int CPL_LAST = 6;

// an irq_o edge caused by a write lies between its accept and two cycles
// after its response
task automatic irq_edge_after(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                              input bit rise, input string what);
  logic [1:0] resp;
  longint accepted;
  longint done;
  longint edge_at;
  int unsigned earlier;
  earlier = rise ? irq_rises.size() : irq_falls.size();
  u_host.u_master.write_timed(addr, data, resp, accepted, done);
  repeat (IRQ_DELAY + 2) @(posedge clk);
  edge_at = -1;
  if (rise && irq_rises.size() > earlier) edge_at = irq_rises[earlier];
  if (!rise && irq_falls.size() > earlier) edge_at = irq_falls[earlier];
  check(edge_at >= accepted && edge_at <= done + IRQ_DELAY && irq == rise, $sformatf(
        "%s: irq_o %s in cycle %0d, write accepted in %0d and answered in %0d",
        what,
        rise ? "rise" : "fall",
        edge_at,
        accepted,
        done
        ));
  note($sformatf(
       "%s: irq_o %s %0d cycles after the write response",
       what,
       rise ? "rose" : "fell",
       edge_at - done
       ));
endtask

task automatic test_spec_irq();
  inv_cmd_rec rec;
  logic [31:0] value;
  logic [1:0] resp;
  longint latency;
  start_up();
  all_sinks_ready();
  u_host.poll_enable = 1'b0;

  // ---------------------------------------------------------------------------
  // irq_o follows IRQ_STATUS & IRQ_ENABLE within two cycles
  // ---------------------------------------------------------------------------
  u_host.reg_write(REG_CMD_CTRL, {16'hC001, 12'h0, 4'(CMD_NOP)});
  u_host.reg_write(REG_DOORBELL, 32'h1);
  repeat (200) @(posedge clk);
  check(irq == 1'b0, "irq_o high with a completion queued and no cause enabled");
  reg_check(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS with a completion queued");
  irq_edge_after(REG_IRQ_ENABLE, 32'h1, 1'b1, "cpl enabled");
  irq_edge_after(REG_IRQ_ENABLE, 32'h0, 1'b0, "cpl disabled");
  irq_edge_after(REG_IRQ_ENABLE, 32'h7, 1'b1, "every cause enabled");
  irq_edge_after(REG_CPL_POP, 32'h1, 1'b0, "last completion popped");

  // a completion raises irq_o by two cycles after the read that sees it
  begin
    inv_bus_req req;
    longint empty_accept;
    int unsigned earlier;
    earlier = irq_rises.size();
    u_host.reg_write(REG_CMD_CTRL, {16'hC002, 12'h0, 4'(CMD_NOP)});
    u_host.reg_write(REG_DOORBELL, 32'h1);
    empty_accept = cycle;
    do begin
      u_host.u_master.read_from(REG_CPL_HEAD, cycle + 1, req);
      if (!req.data[0]) empty_accept = req.accepted;
    end while (!req.data[0] && cycle < empty_accept + 4000);
    repeat (IRQ_DELAY + 1) @(posedge clk);
    check(
        irq_rises.size() > earlier && irq_rises[earlier] >= empty_accept &&
          irq_rises[earlier] <= req.done + IRQ_DELAY,
        $sformatf(
        "completion: irq_o rose in %0d, queue read empty from %0d and full in %0d",
        (irq_rises.size() > earlier) ? irq_rises[earlier] : -1,
        empty_accept,
        req.done
        ));
    irq_edge_after(REG_CPL_POP, 32'h1, 1'b0, "completion popped");
  end

  // the cpl cause holds until the last of two completions is popped
  begin
    int unsigned falls_before;
    u_host.reg_write(REG_CMD_CTRL, {16'hC004, 12'h0, 4'(CMD_NOP)});
    u_host.reg_write(REG_DOORBELL, 32'h1);
    u_host.reg_write(REG_DOORBELL, 32'h1);
    repeat (200) @(posedge clk);
    u_host.reg_read(REG_STATUS, value);
    check(value[STATUS_CPL_LEVEL+:5] == 2, $sformatf("STATUS %h after two doorbells", value));
    falls_before = irq_falls.size();
    u_host.reg_write(REG_CPL_POP, 32'h1);
    repeat (IRQ_DELAY + 1) @(posedge clk);
    reg_check(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS with one of two completions popped");
    check(irq == 1'b1 && irq_falls.size() == falls_before,
          "irq_o fell with one completion left and every cause enabled");
    irq_edge_after(REG_CPL_POP, 32'h1, 1'b0, "second of two completions popped");
    reg_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS with both completions popped");
  end

  // the error cause rises with a refused doorbell and falls with its clear
  u_host.reg_write(REG_IRQ_ENABLE, 32'h4);
  u_host.reg_write(REG_CMD_CTRL, {16'hC003, 12'h0, 4'(CMD_NOP)});
  for (int idx = 0; idx < 40; idx++) begin
    u_host.reg_read(REG_STATUS, value);
    if (value[STATUS_CMD_FULL]) break;
    u_host.reg_write(REG_DOORBELL, 32'h1);
    repeat (20) @(posedge clk);
  end
  check(value[STATUS_CMD_FULL] == 1'b1, "command FIFO never full with the completion queue full");
  irq_edge_after(REG_DOORBELL, 32'h1, 1'b1, "doorbell refused");
  irq_edge_after(REG_ERROR, 32'h1, 1'b0, "ERROR cleared");

  // ---------------------------------------------------------------------------
  // A completion between a queue read and its pop keeps the cpl cause
  // ---------------------------------------------------------------------------
  // The queue holds completion A, which the host has read. The pop of A is
  // answered from CPL_FIRST to CPL_LAST cycles after completion B is due, so
  // in some steps B is posted in the cycle of the pop. B must stay queued
  // and keep the cpl cause, and irq_o may fall only where the pop came
  // first.
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);
  empty_completions();
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1);
  u_host.reg_write(REG_CMD_RULE, 32'h0);
  write_latency(REG_CMD_CTRL, {16'hC0FF, 8'h0, 4'h0, 4'(CMD_STATS_READ)}, latency);
  begin
    longint post_delay;
    int unsigned falls_seen;
    int unsigned kept_high;
    inv_bus_req req;
    int unsigned earlier;
    // doorbell response of a STATS_READ to the rise of irq_o, queue empty
    earlier = irq_rises.size();
    u_host.u_master.write_from(REG_DOORBELL, 32'h1, cycle + 2, req);
    repeat (300) @(posedge clk);
    post_delay = (irq_rises.size() > earlier) ? irq_rises[earlier] - req.done : 0;
    check(irq_rises.size() == earlier + 1, "a STATS_READ completion raised no irq_o edge");
    u_host.reg_write(REG_CPL_POP, 32'h1);
    u_host.reg_write(REG_CMD_CTRL, {16'hC100, 12'h0, 4'(CMD_NOP)});
    u_host.reg_write(REG_DOORBELL, 32'h1);
    repeat (100) @(posedge clk);
    falls_seen = 0;
    kept_high  = 0;
    for (int step = CPL_FIRST; step <= CPL_LAST; step++) begin
      logic [15:0] tag;
      longint due;
      int unsigned falls_before;
      tag = 16'hC200 + 16'(step - CPL_FIRST);
      // A is in the queue and has been read
      expect_head(16'hC100, CMD_NOP, ST_BAD_ARG);
      u_host.reg_write(REG_CMD_CTRL, {tag, 8'h0, 4'h0, 4'(CMD_STATS_READ)});
      falls_before = irq_falls.size();
      u_host.u_master.write_from(REG_DOORBELL, 32'h1, cycle + 2, req);
      due = req.done + post_delay;
      if (due + step >= req.done + 2 + latency) begin
        write_done_at(REG_CPL_POP, 32'h1, due + step, latency, $sformatf("pop at step %0d", step));
      end else begin
        u_host.reg_write(REG_CPL_POP, 32'h1);
      end
      repeat (150) @(posedge clk);
      u_host.reg_read(REG_STATUS, value);
      check(value[STATUS_CPL_LEVEL+:5] == 1 && irq == 1'b1, $sformatf(
            "pop %0d cycles from the next completion: STATUS %h irq_o %0d", step, value, irq));
      expect_head(tag, CMD_STATS_READ, ST_OK);
      if (irq_falls.size() > falls_before) falls_seen++;
      else kept_high++;
      // the cause cannot be cleared by a write
      u_host.reg_write(REG_IRQ_STATUS, 32'h0);
      u_host.reg_write(REG_ERROR, 32'h7);
      reg_check(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after writes to IRQ_STATUS and ERROR");
      check(irq == 1'b1, "irq_o low after writes to IRQ_STATUS and ERROR");
      // B is replaced by a new A
      u_host.reg_write(REG_CPL_POP, 32'h1);
      u_host.reg_write(REG_CMD_CTRL, {16'hC100, 12'h0, 4'(CMD_NOP)});
      u_host.reg_write(REG_DOORBELL, 32'h1);
      repeat (100) @(posedge clk);
    end
    check(falls_seen > 0 && kept_high > 0, $sformatf(
          "pop against a completion: irq_o fell in %0d steps and stayed high in %0d, both expected",
          falls_seen,
          kept_high
          ));
    note($sformatf(
         "pop against a completion (post %0d cycles after the doorbell): irq_o fell in %0d steps, stayed high in %0d",
         post_delay,
         falls_seen,
         kept_high
         ));
  end
  empty_completions();
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);
  u_host.forget();
  u_host.poll_enable = 1'b1;

  event_rises();
endtask


// pops completions until no command is left and the queue is empty
task automatic empty_completions();
  logic [31:0] status;
  do begin
    u_host.reg_read(REG_STATUS, status);
    if (status[STATUS_CPL_LEVEL+:5] != 0) u_host.reg_write(REG_CPL_POP, 32'h1);
  end while (status[STATUS_CPL_LEVEL+:5] != 0 || status[STATUS_CMD_BUSY]);
endtask

task automatic expect_head(input logic [15:0] tag, input inv_opcode_e opcode,
                           input inv_status_e status);
  logic [31:0] head;
  u_host.reg_read(REG_CPL_HEAD, head);
  check(head == {tag, 4'h0, 4'(status), 4'(opcode), 4'h1}, $sformatf(
        "CPL_HEAD %h, %s tag %h status %s expected", head, opcode.name(), tag, status.name()));
endtask

// =============================================================================
// spec_reset_sweep
// =============================================================================
// Frames come on both ports from the end of a reset until after STATUS reads
// ready. DROP_NOT_READY and FRAMES_IN are preloaded by hierarchical name
// after the reset, so that they wrap with the first frame they count.
localparam int unsigned SWEEP_SPACING = 4;

task automatic test_spec_reset_sweep();
  inv_frame sweep[2][$];
  longint busy_accept;
  longint ready_done;
  bit stop;
  logic [31:0] counts[2][NUM_COUNTERS];
  start_up();
  all_sinks_ready();
  settle();

  // reset, then the counters preloaded once the synchronized reset is over
  u_host.poll_enable = 1'b0;
  scoreboard_reset();
  apply_reset(8);
  repeat (4) @(posedge clk);
  @(negedge clk);
  for (int port = 0; port < 2; port++) begin
    wrap_counter(port, C_FRAMES_IN, 1, 0);
    wrap_counter(port, C_NOT_READY, 1, 0);
  end
  for (int port = 0; port < 2; port++) begin
    inv_frame frame;
    frame = raw_frame(port, build_frame(default_spec()));
    frame.resync = 1'b1;
    frame.burst = 1'b1;
    send_frame(frame);
  end

  // frames every few cycles, while STATUS is read back to back
  stop = 1'b0;
  busy_accept = -1;
  ready_done = -1;
  fork
    begin
      longint at;
      at = cycle + 8;
      while (!stop) begin
        for (int port = 0; port < 2; port++) begin
          inv_frame frame;
          frame = timed_miss(port, at, 60);
          frame.may_not_ready = 1'b1;
          send_frame(frame);
          sweep[port].push_back(frame);
        end
        at += SWEEP_SPACING;
        while (cycle + 2 < at) @(posedge clk);
      end
    end
    begin
      inv_bus_req req;
      do begin
        u_host.u_master.read_from(REG_STATUS, cycle + 1, req);
        if (!req.data[STATUS_READY]) busy_accept = req.accepted;
      end while (!req.data[STATUS_READY] && cycle < busy_accept + 4 * RULE_IDS);
      ready_done = req.done;
      repeat (100) @(posedge clk);
      stop = 1'b1;
    end
  join
  wait_sources();
  repeat (300) @(posedge clk);
  check(ready_done > 0 && busy_accept > 0, "STATUS.ready never read 0 and then 1 after the reset");

  // every frame that came while the sweep ran is dropped and none later
  begin
    int unsigned during[2];
    int unsigned between[2];
    int unsigned after_ready[2];
    int unsigned kept[2];
    for (int port = 0; port < 2; port++) begin
      inv_out_frame outs[$];
      int unsigned next_out;
      outs = (port == 0) ? u_tx0.frames : u_tx1.frames;
      next_out = 0;
      during[port] = 0;
      between[port] = 0;
      after_ready[port] = 0;
      kept[port] = 0;
      foreach (sweep[port][idx]) begin
        inv_frame frame;
        bit out;
        frame = sweep[port][idx];
        // misses leave unedited and in order
        out   = next_out < outs.size() && first_difference(outs[next_out].data, frame.data) < 0;
        if (out) next_out++;
        kept[port] += out;
        if (frame.first_cycle <= busy_accept) begin
          during[port]++;
          check(!out && !record_seen(frame), $sformatf(
                "port %0d frame %0d in at %0d, during the sweep (STATUS busy at %0d): %s",
                port,
                frame.id,
                frame.first_cycle,
                busy_accept,
                out ? "delivered" : "record sent"
                ));
        end else if (frame.first_cycle > ready_done) begin
          after_ready[port]++;
          check(out, $sformatf(
                "port %0d frame %0d in at %0d, after STATUS ready at %0d, dropped",
                port,
                frame.id,
                frame.first_cycle,
                ready_done
                ));
        end else begin
          between[port]++;
        end
      end
    end
    for (int port = 0; port < 2; port++) u_host.read_counters(port, counts[port]);
    for (int port = 0; port < 2; port++) begin
      logic [31:0] dropped;
      dropped = counts[port][C_NOT_READY] + 32'h1;
      check(
          dropped >= during[port] && dropped <= during[port] + between[port] &&
            dropped == sweep[port].size() - kept[port],
          $sformatf(
          {
            "port %0d: DROP_NOT_READY counted %0d from 0xFFFFFFFF, %0d frames during the sweep, ",
            "%0d at its end, %0d delivered of %0d"
          },
          port,
          dropped,
          during[port],
          between[port],
          kept[port],
          sweep[port].size()
          ));
      check(counts[port][C_NOT_READY] < 32'h0001_0000 && counts[port][C_FRAMES_IN] < 32'h0001_0000,
            $sformatf(
            "port %0d: DROP_NOT_READY %h FRAMES_IN %h, wrapped expected",
            port,
            counts[port][C_NOT_READY],
            counts[port][C_FRAMES_IN]
            ));
      note($sformatf(
           "port %0d: %0d frames during the sweep, %0d at its end, %0d after",
           port,
           during[port],
           between[port],
           after_ready[port]
           ));
    end
    check(during[0] > 0 && after_ready[0] > 0, "no frame on both sides of the sweep end");
  end
  u_host.poll_enable = 1'b1;
  settle();
endtask

// =============================================================================
// spec_error_clear
// =============================================================================
// The event queue is filled and one more rule of timeout 1 stays
// unreported, so from then on each aging pass refuses exactly one event, at
// the same point of the pass. Without traffic or commands the passes repeat
// at the tick, so the refusal found by reading EVT_DROPS back to back gives
// the refusal cycle of every later pass to within the read time.
localparam int CLEAR_FIRST = -12;
localparam int CLEAR_LAST = 4;
// cycles by which a tick may follow its place counted from the tick write
localparam int TICK_PHASE = 4;

// EVT_DROPS read back to back until it moves, and the cycle of the read that
// saw the move
task automatic next_refusal(input logic [31:0] count, input longint deadline,
                            output logic [31:0] value, output longint seen);
  inv_bus_req req;
  do
    u_host.u_master.read_from(REG_EVT_DROPS, cycle + 1, req);
  while (req.data == count && cycle < deadline);
  value = req.data;
  seen  = req.done;
endtask

// One pass, with or without the clear of ERROR.evt_overflow answered step
// cycles from the expected refusal. Gives the bit after the pass and whether irq_o,
// with only the error cause enabled, fell meanwhile.
task automatic clear_step(input bit clear, input int step, input longint anchor,
                          input longint latency, input logic [31:0] drops_after,
                          output bit left_set, output bit fell);
  int unsigned falls_before;
  logic [31:0] error;
  logic [31:0] drops;
  falls_before = irq_falls.size();
  if (clear) begin
    write_done_at(REG_ERROR, 32'h2, anchor + step, latency, $sformatf("clear at step %0d", step));
  end
  while (cycle < anchor + 40) @(posedge clk);
  u_host.reg_read(REG_ERROR, error);
  u_host.reg_read(REG_EVT_DROPS, drops);
  check(drops == drops_after, $sformatf(
        "EVT_DROPS %h after the pass of step %0d, %h expected from one refusal a pass",
        drops,
        step,
        drops_after
        ));
  check(irq == error[1], $sformatf(
        "irq_o %0d with ERROR %h and only the error cause enabled", irq, error));
  left_set = error[1];
  fell = irq_falls.size() > falls_before;
endtask

task automatic test_spec_error_clear();
  inv_cmd_rec idle;
  logic [31:0] drops;
  logic [31:0] value;
  longint tick;
  longint tick_set;
  longint period;
  longint anchor;
  longint latency;
  longint refusal[2];
  int low;
  int high;
  bit set_at[int];
  bit fell_at[int];
  start_up();
  all_sinks_ready();
  tick = 9 * RULE_IDS / 4;
  for (int idx = 0; idx <= int'(EVENT_ENTRIES); idx++) begin
    idle_rule(alloc_slot(), alloc_rule(), 1, idle);
  end
  u_host.poll_enable = 1'b0;
  write_latency(REG_IRQ_ENABLE, 32'h4, latency);

  // ---------------------------------------------------------------------------
  // AGE_TICK of 0 from reset: no pass runs
  // ---------------------------------------------------------------------------
  repeat (tick) @(posedge clk);
  u_host.reg_read(REG_STATUS, value);
  check(value[STATUS_EVT_LEVEL+:5] == 0, $sformatf(
        "STATUS %h with AGE_TICK 0 since reset and 17 rules of timeout 1, no event expected", value
        ));

  // ---------------------------------------------------------------------------
  // EVT_DROPS across the wrap
  // ---------------------------------------------------------------------------
  // The count is preloaded by hierarchical name at 0xFFFFFFFE. The first
  // pass queues 16 events and refuses one, and each later pass one more.
  @(negedge clk);
`ifndef INV_GATE_NETLIST
  u_dut.u_ctrl.u_regs.evt_drops_q = 32'hFFFF_FFFE;
`else
  fail("EVT_DROPS preload needs the RTL hierarchy");
`endif
  u_host.reg_write(REG_AGE_TICK, 32'(tick));
  tick_set = cycle;
  next_refusal(32'hFFFF_FFFE, cycle + tick + age_pass_bound(), drops, refusal[0]);
  check(drops == 32'hFFFF_FFFF, $sformatf(
        "EVT_DROPS %h after the first pass, FFFFFFFF expected", drops));
  next_refusal(drops, cycle + 2 * tick + age_pass_bound(), drops, refusal[1]);
  check(drops == 32'h0, $sformatf("EVT_DROPS %h after the second pass, 0 expected", drops));
  u_host.reg_read(REG_STATUS, value);
  check(value[STATUS_EVT_LEVEL+:5] == EVENT_ENTRIES, $sformatf(
        "STATUS %h with the event queue full", value));
  reg_check(REG_ERROR, 32'h2, "ERROR.evt_overflow after the refusals");
  period = refusal[1] - refusal[0];
  check(period >= tick - 8 && period <= tick + 8, $sformatf(
        "refusals %0d cycles apart, passes every tick of %0d expected", period, tick));
  note($sformatf("one refusal a pass, %0d cycles apart", period));

  // ---------------------------------------------------------------------------
  // A new error in the cycle of its clear leaves the bit set
  // ---------------------------------------------------------------------------
  // The clear of ERROR.evt_overflow is answered from CLEAR_FIRST to
  // CLEAR_LAST cycles around the refusal, one step a pass, so one step
  // clears in the cycle of the refusal. The bit is left set up to a last
  // step and clear after it, found by bisection. At that last step the
  // clear and the refusal meet in one cycle, so the bit never drops and
  // irq_o must not fall. A step before it drops the bit for the cycles
  // between its clear and the refusal. Each step starts with the bit set,
  // so a pass without a clear follows a step that left it clear.
  anchor = refusal[1];
  drops = 32'h0;
  low = CLEAR_FIRST - 1;
  high = CLEAR_LAST + 1;
  while (high - low > 1) begin
    int step;
    bit left_set;
    bit fell;
    step = (low + high) / 2;
    anchor += period;
    drops += 32'h1;
    clear_step(1'b1, step, anchor, latency, drops, left_set, fell);
    set_at[step]  = left_set;
    fell_at[step] = fell;
    if (left_set) begin
      low = step;
    end else begin
      high = step;
      anchor += period;
      drops += 32'h1;
      clear_step(1'b0, step, anchor, latency, drops, left_set, fell);
      check(left_set, "a pass without a clear left ERROR.evt_overflow clear");
    end
  end
  check(low >= CLEAR_FIRST && high <= CLEAR_LAST, $sformatf(
        "ERROR.evt_overflow after a clear at steps %0d to %0d: last set step %0d, first clear %0d",
        CLEAR_FIRST,
        CLEAR_LAST,
        low,
        high
        ));
  if (set_at.exists(low)) begin
    check(!fell_at[low], $sformatf(
          "clear at step %0d met the refusal and left ERROR.evt_overflow set, but irq_o fell", low
          ));
  end
  foreach (set_at[step]) begin
    note($sformatf(
         "clear at step %0d: bit %0s, irq_o %0s",
         step,
         set_at[step] ? "set" : "clear",
         fell_at[step] ? "fell" : "stayed"
         ));
  end

  // ---------------------------------------------------------------------------
  // AGE_TICK of 0 stops aging
  // ---------------------------------------------------------------------------
  // No pass starts after the write of 0, and a pass already running ends.
  // Ticks come every AGE_TICK cycles from the write of the tick, so a
  // refusal after the write is allowed only from the pass of a tick that
  // came before the write response, give or take the tick's phase.
  begin
    logic [1:0] resp;
    longint accepted;
    longint stopped;
    longint seen;
    longint pass;
    longint pass_tick;
    u_host.u_master.write_timed(REG_AGE_TICK, 32'h0, resp, accepted, stopped);
    next_refusal(drops, stopped + 2 * period, value, seen);
    if (value != drops) begin
      pass = (seen - refusal[0] + tick / 2) / tick + 1;
      pass_tick = tick_set + pass * tick;
      check(value == drops + 32'h1 && pass_tick <= stopped + TICK_PHASE, $sformatf(
            {
              "EVT_DROPS %h in cycle %0d after AGE_TICK was set to 0 in cycle %0d, from the ",
              "pass of a tick near cycle %0d"
            },
            value,
            seen,
            stopped,
            pass_tick
            ));
      note($sformatf("with AGE_TICK 0: the pass running at the write refused in cycle %0d",
                     seen));
      drops = value;
      next_refusal(drops, seen + 2 * period, value, seen);
    end
    check(value == drops, $sformatf(
          "EVT_DROPS %h two ticks after the last pass with AGE_TICK 0, %h expected", value, drops
          ));
    reg_check(REG_AGE_TICK, 32'h0, "AGE_TICK after a write of 0");
  end
  u_host.reg_read(REG_STATUS, value);
  check(value[STATUS_EVT_LEVEL+:5] == EVENT_ENTRIES, $sformatf(
        "STATUS %h with aging stopped and the event queue full", value));

  // irq_o with the evt cause, enabled with 16 events queued and popped to
  // the last
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);
  u_host.reg_write(REG_ERROR, 32'h3);
  irq_edge_after(REG_IRQ_ENABLE, 32'h2, 1'b1, "evt enabled");
  for (int idx = 1; idx < int'(EVENT_ENTRIES); idx++) u_host.reg_write(REG_EVT_POP, 32'h1);
  check(irq == 1'b1, "irq_o low with one event left and the evt cause enabled");
  u_host.reg_read(REG_IRQ_STATUS, value);
  check(value[1] == 1'b1, $sformatf("IRQ_STATUS %h with one event left, evt cause clear", value));
  irq_edge_after(REG_EVT_POP, 32'h1, 1'b0, "last event popped");
  u_host.reg_read(REG_IRQ_STATUS, value);
  check(value[1] == 1'b0, $sformatf("IRQ_STATUS %h with the event queue empty, evt cause set", value));
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);
  poll_events();
  u_host.poll_enable = 1'b1;
  settle();
endtask
