// =============================================================================
// tb_lookup.sv : lookup pipeline test with both sub-units
// =============================================================================

`timescale 1ns / 1ps

module tb_lookup #(
    parameter int unsigned NUM_BANKS       = 4,
    parameter int unsigned BANK_ENTRIES    = 8192,
    parameter int unsigned TCAM_ENTRIES    = 512,
    parameter int unsigned TCAM_SLICE_BITS = 8
);

  import inv_pkg::*;
  import lookup_model_pkg::*;

  localparam int unsigned NUM_SRCS = 2;
  localparam int unsigned RULE_IDS = NUM_BANKS * BANK_ENTRIES + TCAM_ENTRIES;
  localparam int unsigned CMD_TIMEOUT = 20000;
  localparam logic [31:0] PROBE_META = 32'h8000_0000;
  localparam logic [7:0] TCP = 8'd6;
  localparam logic [7:0] UDP = 8'd17;
  localparam int unsigned FULL_PREFIX = 128;
  // out-of-range bank and slot numbers exist only below the field limits
  localparam bit BAD_BANK_OK = NUM_BANKS < (1 << BANK_W);
  localparam bit BAD_SLOT_OK = TCAM_ENTRIES < (1 << TSLOT_W);

  // ===========================================================================
  // Clock, reset, cycle count
  // ===========================================================================
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle;
  longint max_cycles;

  always #1 clk = ~clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                        ready;
  logic                        key_valid;
  inv_key_req_t                key_req;
  logic                        result_valid;
  inv_result_t                 result;
  logic                        cmd_valid;
  inv_cmd_t                    cmd;
  logic                        cmd_ready;
  logic                        cpl_valid;
  inv_cpl_t                    cpl;
  logic                        rule_op_valid;
  inv_rule_op_t                rule_op;
  logic                        rule_op_done;
  logic         [NUM_SRCS-1:0] retire;

  inv_lookup #(
      .NUM_BANKS      (NUM_BANKS),
      .BANK_ENTRIES   (BANK_ENTRIES),
      .TCAM_ENTRIES   (TCAM_ENTRIES),
      .TCAM_SLICE_BITS(TCAM_SLICE_BITS),
      .NUM_SRCS       (NUM_SRCS)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ready_o        (ready),
      .key_valid_i    (key_valid),
      .key_i          (key_req),
      .result_valid_o (result_valid),
      .result_o       (result),
      .cmd_valid_i    (cmd_valid),
      .cmd_i          (cmd),
      .cmd_ready_o    (cmd_ready),
      .cpl_valid_o    (cpl_valid),
      .cpl_o          (cpl),
      .rule_op_valid_o(rule_op_valid),
      .rule_op_o      (rule_op),
      .rule_op_done_i (rule_op_done),
      .retire_i       (retire)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  int unsigned checks;
  int unsigned errors;

  task automatic check(input bit cond, input string what);
    checks++;
    if (!cond) begin
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic string fmt_result(input logic hit, input logic [RULE_ID_W-1:0] rule_id,
                                       input logic [PRIO_W-1:0] prio, input inv_action_t action);
    return $sformatf("hit %0d rule %0d prio %0d action %h", hit, rule_id, prio, action);
  endfunction

  // ===========================================================================
  // Reference state
  // ===========================================================================
  lookup_model state;
  lookup_model next;

  // command window, from acceptance to completion
  typedef struct {
    int          id;
    inv_cmd_t    cmd;
    inv_status_e status;
    longint      accept;
    bit          needs_prep;
    longint      prep_done;
    bit          deact_seen;
    longint      deact_cycle;
    bit          removes;
    int unsigned keys_in_flight;
    bit          full_allowed;
  } window_t;

  window_t      win;
  int unsigned  win_removed     [$];
  inv_rule_op_t win_ops         [$];
  bit           cmd_active;
  inv_rule_op_t ops_seen        [$];
  bit           window_new_seen [int];
  int unsigned  early_commits;
  int unsigned  full_count;
  int unsigned  drained_deletes;
  int unsigned  status_count    [int];
  int           window_count;

  // keys between issue and result
  typedef struct {
    longint        issue;
    inv_key_req_t  req;
    model_result_t old_result;
    model_result_t new_result;
    bit            allow_old;
    bit            allow_new;
    int            window;
  } expect_t;

  // keys between issue and retirement
  typedef struct {
    longint               issue;
    bit                   has_result;
    bit                   hit;
    logic [RULE_ID_W-1:0] rule_id;
  } flight_t;

  expect_t     expect_q     [       $];
  flight_t     flight_q     [NUM_SRCS]     [$];
  longint      retire_due   [NUM_SRCS]     [$];
  int unsigned retire_lat   [NUM_SRCS];
  longint      deleted_at   [int unsigned];
  int unsigned results_seen;
  int unsigned hits_seen;

  // ===========================================================================
  // Key source
  // ===========================================================================
  typedef struct {
    inv_key_t         value;
    logic [KEY_W-1:0] mask;
  } key_template_t;

  bit                        keys_on;
  bit                        pool_from_model;
  key_template_t             key_pool        [       $];
  int unsigned               key_pct;
  int unsigned               key_reserve;
  int unsigned               miss_pct;
  bit                        load_schedule;
  inv_key_t                  probe_q         [       $];
  int unsigned               probe_sent;
  int unsigned               probe_done;
  model_result_t             probe_result;
  logic          [SEQ_W-1:0] seq_next        [NUM_SRCS];

  function automatic logic [IP_ADDR_W-1:0] ipv4_mapped(input logic [31:0] address);
    return {80'h0, 16'hFFFF, address};
  endfunction

  // documentation prefix, a few sites and subnets, random interface IDs
  function automatic logic [IP_ADDR_W-1:0] ipv6_like();
    return {32'h2001_0DB8, 16'($urandom_range(3)), 16'($urandom_range(15)), $urandom, $urandom};
  endfunction

  // whole-key random values, with IPv4-mapped or IPv6-like addresses in
  // half of them
  function automatic inv_key_t random_key();
    inv_key_t value;
    for (int word = 0; word < KEY_W / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    case ($urandom_range(3))
      0: begin
        value.ip_src   = ipv4_mapped($urandom);
        value.ip_dst   = ipv4_mapped($urandom);
        value.ip_label = '0;
      end
      1: begin
        value.ip_src = ipv6_like();
        value.ip_dst = ipv6_like();
      end
      default: ;
    endcase
    return value;
  endfunction

  // address prefix of an IPv4 prefix length
  function automatic int unsigned ipv4_prefix(input int unsigned length);
    return 96 + length;
  endfunction

  // ones in the leading bits of an address
  function automatic logic [IP_ADDR_W-1:0] lead_ones(input int unsigned length);
    return ~({IP_ADDR_W{1'b1}} >> length);
  endfunction

  function automatic inv_cmd_t random_cmd();
    logic [4*KEY_W-1:0] bits;
    bits = {random_key(), random_key(), random_key(), random_key()};
    return inv_cmd_t'(bits[$bits(inv_cmd_t)-1:0]);
  endfunction

  function automatic inv_key_t fill_key(input inv_key_t value, input logic [KEY_W-1:0] mask);
    return (value & mask) | (random_key() & ~mask);
  endfunction

  // a key that hits a rule of the committed state, or a random key
  function automatic inv_key_t model_key();
    int unsigned choice;
    int unsigned slots  [$];
    choice = $urandom_range(99);
    if (choice < 45 && state.exact.size() > 0) begin
      exact_rule_t rule;
      rule = state.exact[$urandom_range(state.exact.size()-1)];
      return fill_key(rule.key, model_mask(state.profile[rule.bank]));
    end
    if (choice < 85 && state.tcam.size() > 0) begin
      int unsigned slot;
      foreach (state.tcam[index]) slots.push_back(index);
      slot = slots[$urandom_range(slots.size()-1)];
      return fill_key(state.tcam[slot].value, state.tcam[slot].mask);
    end
    return random_key();
  endfunction

  function automatic inv_key_t pick_key();
    key_template_t template;
    if (pool_from_model) return model_key();
    if (key_pool.size() == 0 || $urandom_range(99) < miss_pct) return random_key();
    template = key_pool[$urandom_range(key_pool.size()-1)];
    return fill_key(template.value, template.mask);
  endfunction

  // ===========================================================================
  // Drivers, on the falling edge
  // ===========================================================================
  bit           cmd_req;
  bit           cmd_accepted;
  bit           cmd_hold;
  inv_cmd_t     cmd_next;
  inv_cpl_t     last_cpl;
  bit           op_serving;
  int unsigned  op_delay;
  int unsigned  op_delay_max;
  inv_rule_op_t op_held;

  always @(negedge clk) begin
    // keys
    key_valid = 1'b0;
    if (rst_n && ready && keys_on) begin
      bit free;
      // full load leaves no update slot, so it runs only in short bursts
      if (load_schedule) begin
        if (cycle % 3000 < 200) begin
          key_reserve = 0;
          key_pct     = 100;
        end else if (cycle % 3000 >= 1500 && cycle % 3000 < 1800) begin
          key_reserve = 0;
          key_pct     = 40;
        end else begin
          key_reserve = 3;
          key_pct     = 100;
        end
      end
      free = (key_reserve == 0) || ((cycle % key_reserve) != key_reserve - 1);
      // the first key after reset goes in the first ready cycle
      if ((free && (probe_q.size() > 0 || $urandom_range(99) < key_pct)) || first_key < 0) begin
        key_valid   = 1'b1;
        key_req.src = SRC_W'($urandom_range(NUM_SRCS - 1));
        key_req.seq = seq_next[key_req.src];
        seq_next[key_req.src]++;
        if (probe_q.size() > 0) begin
          key_req.meta = PROBE_META | probe_sent;
          key_req.key  = probe_q.pop_front();
          probe_sent++;
        end else begin
          key_req.meta = {1'b0, 31'($urandom)};
          key_req.key  = pick_key();
        end
      end
    end

    // retirement by the consumer
    for (int src = 0; src < NUM_SRCS; src++) begin
      retire[src] = (retire_due[src].size() > 0) && (retire_due[src][0] == cycle);
    end

    // command, held until completion or only until acceptance
    if (cmd_req && (!cmd_accepted || cmd_hold)) begin
      cmd_valid = 1'b1;
      cmd       = cmd_next;
    end else begin
      cmd_valid = 1'b0;
      cmd       = random_cmd();
    end

    // rule ops
    rule_op_done = 1'b0;
    if (op_serving) begin
      if (op_delay == 0) begin
        rule_op_done = 1'b1;
      end else begin
        op_delay--;
      end
    end
  end

  // ===========================================================================
  // Monitor, on the rising edge
  // ===========================================================================
  function automatic bit same_result(input model_result_t expected);
    if (result.hit != expected.hit) return 1'b0;
    if (!expected.hit) return result.action == '0;
    return (result.rule_id == expected.rule_id) && (result.prio == expected.prio)
        && (result.action == expected.action);
  endfunction

  task automatic on_completion();
    check(cmd_active, "completion without a command");
    if (!cmd_active) return;
    check(cpl.tag == win.cmd.tag, "completion tag");
    check(cpl.opcode == win.cmd.opcode, "completion opcode");

    // where the model allows FULL as well, a refused insert leaves the tables
    if (win.full_allowed && cpl.status == ST_FULL) begin
      win.status = ST_FULL;
      next       = state.clone();
      win_ops.delete();
    end
    if (cpl.status == ST_FULL) begin
      full_count++;
      check(cpl.data0 == '0 && cpl.data1 == '0, "FULL completion carries no data");
    end
    check(cpl.status == win.status, $sformatf(
          "command %s tag %0d: status %s, expected %s",
          win.cmd.opcode.name(),
          win.cmd.tag,
          cpl.status.name(),
          win.status.name()
          ));
    check(!op_serving, "rule op still open at completion");
    check(ops_seen.size() == win_ops.size(), $sformatf(
          "command %s: %0d rule ops, expected %0d",
          win.cmd.opcode.name(),
          ops_seen.size(),
          win_ops.size()
          ));
    foreach (win_ops[idx]) begin
      if (idx < ops_seen.size()) begin
        check(
            ops_seen[idx].kind == win_ops[idx].kind
              && ops_seen[idx].rule_id == win_ops[idx].rule_id
              && (ops_seen[idx].kind == RULE_DEACTIVATE
                  || ops_seen[idx].timeout == win_ops[idx].timeout),
            $sformatf(
            "command %s: rule op %0d is %s rule %0d, expected %s rule %0d",
            win.cmd.opcode.name(),
            idx,
            ops_seen[idx].kind.name(),
            ops_seen[idx].rule_id,
            win_ops[idx].kind.name(),
            win_ops[idx].rule_id
            ));
      end
    end

    // drain: every key issued before acceptance has retired
    if (win.removes && cpl.status == ST_OK) begin
      for (int src = 0; src < NUM_SRCS; src++) begin
        if (flight_q[src].size() > 0) begin
          check(flight_q[src][0].issue >= win.accept, $sformatf(
                "source %0d key of cycle %0d still in flight at a delete completion",
                src,
                flight_q[src][0].issue
                ));
        end
      end
      if (win.keys_in_flight > 0) drained_deletes++;
      foreach (win_removed[idx]) deleted_at[win_removed[idx]] = cycle;
    end

    status_count[int'(cpl.status)]++;
    last_cpl   = cpl;
    state      = next;
    cmd_active = 1'b0;
    cmd_req    = 1'b0;
  endtask

  task automatic on_accept();
    int idx;
    check(!cmd_active, "command accepted while one is active");
    check(cmd_req && !cmd_accepted, "command accepted twice");
    check(cmd == cmd_next, "accepted command differs from the one offered");
    cmd_active   = 1'b1;
    cmd_accepted = 1'b1;
    window_count++;
    win.id             = window_count;
    win.cmd            = cmd;
    win.accept         = cycle;
    win.needs_prep     = cmd.opcode inside {CMD_EXACT_INSERT, CMD_TCAM_WRITE};
    win.prep_done      = -1;
    win.deact_seen     = 1'b0;
    win.deact_cycle    = 0;
    win.removes        = 1'b0;
    win.keys_in_flight = 0;
    for (int src = 0; src < NUM_SRCS; src++) win.keys_in_flight += flight_q[src].size();
    win_removed.delete();
    win_ops.delete();
    ops_seen.delete();

    // rule ops and removals follow from the state before the command
    next             = state.clone();
    win.status       = next.apply(cmd);
    win.full_allowed = (win.status == ST_OK) && state.full_allowed(cmd);
    if (win.status == ST_OK) begin
      case (cmd.opcode)
        CMD_EXACT_INSERT: begin
          win_ops.push_back('{kind: RULE_PREP, rule_id: cmd.rule_id, timeout: cmd.timeout});
        end
        CMD_EXACT_MODIFY: begin
          idx = state.find_exact(cmd.bank, cmd.key);
          win_ops.push_back('{kind: RULE_TIMEOUT, rule_id: state.exact[idx].rule_id,
                            timeout: cmd.timeout});
        end
        CMD_EXACT_DELETE: begin
          idx = state.find_exact(cmd.bank, cmd.key);
          win.removes = 1'b1;
          win_removed.push_back(state.exact[idx].rule_id);
          win_ops.push_back('{kind: RULE_DEACTIVATE, rule_id: state.exact[idx].rule_id,
                            timeout: '0});
        end
        CMD_TCAM_WRITE: begin
          win_ops.push_back('{kind: RULE_PREP, rule_id: cmd.rule_id, timeout: cmd.timeout});
          if (cmd.retire_en) begin
            win.removes = 1'b1;
            win_removed.push_back(state.tcam[cmd.retire_slot].rule_id);
            win_ops.push_back('{kind: RULE_DEACTIVATE,
                              rule_id: state.tcam[cmd.retire_slot].rule_id, timeout: '0});
          end
        end
        CMD_TCAM_MODIFY: begin
          win_ops.push_back('{kind: RULE_TIMEOUT, rule_id: state.tcam[cmd.slot].rule_id,
                            timeout: cmd.timeout});
        end
        CMD_TCAM_DELETE: begin
          win.removes = 1'b1;
          win_removed.push_back(state.tcam[cmd.slot].rule_id);
          win_ops.push_back('{kind: RULE_DEACTIVATE, rule_id: state.tcam[cmd.slot].rule_id,
                            timeout: '0});
        end
        default: ;
      endcase
    end
  endtask

  task automatic on_rule_op();
    if (rule_op_done) begin
      op_serving = 1'b0;
      if (op_held.kind == RULE_PREP && cmd_active) win.prep_done = cycle;
    end else if (rule_op_valid && !op_serving) begin
      check(cmd_active, "rule op outside a command");
      op_serving = 1'b1;
      op_held    = rule_op;
      op_delay   = $urandom_range(op_delay_max);
      ops_seen.push_back(rule_op);
      if (rule_op.kind == RULE_DEACTIVATE && !win.deact_seen) begin
        win.deact_seen  = 1'b1;
        win.deact_cycle = cycle;
      end
    end else if (op_serving) begin
      check(rule_op_valid && rule_op == op_held, "rule op held until done");
    end
  endtask

  task automatic on_key();
    expect_t entry;
    entry.issue = cycle;
    entry.req   = key_req;
    if (cmd_active) begin
      entry.old_result = state.lookup(key_req.key);
      entry.new_result = next.lookup(key_req.key);
      entry.allow_new  = win.needs_prep ? (win.prep_done >= 0 && cycle > win.prep_done)
                                        : (cycle > win.accept);
      entry.allow_old = !(win.deact_seen && cycle >= win.deact_cycle);
      entry.window = win.id;
    end else begin
      entry.old_result = state.lookup(key_req.key);
      entry.new_result = entry.old_result;
      entry.allow_old  = 1'b1;
      entry.allow_new  = 1'b1;
      entry.window     = 0;
    end
    expect_q.push_back(entry);
    flight_q[key_req.src].push_back('{issue: cycle, has_result: 1'b0, hit: 1'b0, rule_id: '0});
  endtask

  task automatic on_result();
    expect_t entry;
    bit      match_old;
    bit      match_new;
    int      src;
    check(expect_q.size() > 0, "result without a key");
    if (expect_q.size() == 0) return;
    entry = expect_q.pop_front();
    results_seen++;
    if (result.hit) hits_seen++;
    check(cycle == entry.issue + LOOKUP_LATENCY, $sformatf(
          "result of the key of cycle %0d came after %0d cycles", entry.issue, cycle - entry.issue
          ));
    check(
        result.src == entry.req.src && result.seq == entry.req.seq
          && result.meta == entry.req.meta && result.key == entry.req.key,
        "result carries the request unchanged");

    match_old = entry.allow_old && same_result(entry.old_result);
    match_new = entry.allow_new && same_result(entry.new_result);
    check(match_old || match_new, $sformatf(
          "key of cycle %0d: got %s, expected %s%s",
          entry.issue,
          fmt_result(
              result.hit, result.rule_id, result.prio, result.action
          ),
          fmt_result(
              entry.allow_old ? entry.old_result.hit : entry.new_result.hit,
              entry.allow_old ? entry.old_result.rule_id : entry.new_result.rule_id,
              entry.allow_old ? entry.old_result.prio : entry.new_result.prio,
              entry.allow_old ? entry.old_result.action : entry.new_result.action
          ),
          (entry.allow_old && entry.allow_new && entry.old_result != entry.new_result) ? $sformatf(
              " or %s",
              fmt_result(
                  entry.new_result.hit,
                  entry.new_result.rule_id,
                  entry.new_result.prio,
                  entry.new_result.action
              )
          ) : ""
          ));

    // one commit point per command: once a key sees the new rule, no later
    // key of the same window sees the old one
    if (entry.window > 0 && entry.old_result != entry.new_result) begin
      if (match_new && !match_old) begin
        if (!window_new_seen.exists(entry.window)) early_commits++;
        window_new_seen[entry.window] = 1'b1;
      end
      if (match_old && !match_new) begin
        check(!window_new_seen.exists(entry.window), $sformatf(
              "key of cycle %0d saw the old rule after a key saw the new one", entry.issue));
      end
    end

    // probes
    if ((result.meta & PROBE_META) != 0) begin
      probe_result = '{
          hit: result.hit,
          rule_id: result.rule_id,
          prio: result.prio,
          action: result.action
      };
      probe_done++;
    end

    // consumer
    src = int'(result.src);
    retire_due[src].push_back(cycle + longint'(retire_lat[src]));
    foreach (flight_q[src][idx]) begin
      if (!flight_q[src][idx].has_result) begin
        flight_q[src][idx].has_result = 1'b1;
        flight_q[src][idx].hit        = result.hit;
        flight_q[src][idx].rule_id    = result.rule_id;
        break;
      end
    end
  endtask

  task automatic on_retire(input int src);
    flight_t key;
    void'(retire_due[src].pop_front());
    check(flight_q[src].size() > 0, "retire without a key in flight");
    if (flight_q[src].size() == 0) return;
    key = flight_q[src].pop_front();
    check(key.has_result, "retire before the result");
    if (key.hit && deleted_at.exists(int'(key.rule_id))) begin
      check(key.issue >= deleted_at[int'(key.rule_id)], $sformatf(
            "key of cycle %0d hit rule %0d and retired after its removal completed",
            key.issue,
            key.rule_id
            ));
    end
  endtask

  bit     ready_seen;
  longint ready_rise;
  longint first_key;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ready && !ready_seen) begin
        ready_seen = 1'b1;
        ready_rise = cycle;
      end
      if (key_valid && first_key < 0) first_key = cycle;
      if (cpl_valid) on_completion();
      if (cmd_valid && cmd_ready) on_accept();
      on_rule_op();
      if (key_valid) on_key();
      if (result_valid) on_result();
      for (int src = 0; src < NUM_SRCS; src++) begin
        if (retire[src]) on_retire(src);
      end
      if (expect_q.size() > 0) begin
        check(expect_q[0].issue + LOOKUP_LATENCY >= cycle, $sformatf(
              "no result for the key of cycle %0d", expect_q[0].issue));
        if (expect_q[0].issue + LOOKUP_LATENCY < cycle) void'(expect_q.pop_front());
      end
      if (cmd_active && cycle - win.accept > CMD_TIMEOUT) begin
        check(1'b0, $sformatf("command %s did not complete", win.cmd.opcode.name()));
        cmd_active = 1'b0;
        cmd_req    = 1'b0;
      end
    end
    cycle++;
    if (cycle > max_cycles) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ===========================================================================
  // Test helpers
  // ===========================================================================
  logic [TAG_W-1:0] tag_next;

  function automatic inv_cmd_t new_cmd(input inv_opcode_e opcode);
    inv_cmd_t value;
    value        = '0;
    value.opcode = opcode;
    value.tag    = tag_next;
    tag_next++;
    return value;
  endfunction

  function automatic inv_action_t random_action();
    logic [4*KEY_W-1:0] bits;
    bits = {random_key(), random_key(), random_key(), random_key()};
    return inv_action_t'(bits[ACTION_W-1:0]);
  endfunction

  task automatic run_cmd(input inv_cmd_t value);
    repeat ($urandom_range(3)) @(posedge clk);
    cmd_next     = value;
    cmd_accepted = 1'b0;
    cmd_hold     = 1'($urandom_range(1));
    cmd_req      = 1'b1;
    while (cmd_req) @(posedge clk);
  endtask

  task automatic probe(input inv_key_t key, output model_result_t value);
    int unsigned want;
    want = probe_sent + probe_q.size() + 1;
    probe_q.push_back(key);
    while (probe_done < want) @(posedge clk);
    value = probe_result;
  endtask

  task automatic expect_rule(input inv_key_t key, input logic hit, input int unsigned rule_id,
                             input string what);
    model_result_t value;
    probe(key, value);
    check(value.hit == hit && (!hit || value.rule_id == RULE_ID_W'(rule_id)), $sformatf(
          "%s: got hit %0d rule %0d, expected hit %0d rule %0d",
          what,
          value.hit,
          value.rule_id,
          hit,
          rule_id
          ));
  endtask

  task automatic set_profile(input int unsigned bank, input logic [NUM_FIELDS-1:0] fields,
                             input int unsigned src_prefix, input int unsigned dst_prefix);
    inv_cmd_t value;
    value                    = new_cmd(CMD_PROFILE_SET);
    value.bank               = BANK_W'(bank);
    value.profile.field_en   = fields;
    value.profile.src_prefix = 8'(src_prefix);
    value.profile.dst_prefix = 8'(dst_prefix);
    value.profile.seed       = $urandom;
    run_cmd(value);
  endtask

  task automatic exact_insert(input int unsigned bank, input inv_key_t key,
                              input int unsigned rule_id, input int unsigned prio,
                              input inv_action_t action);
    inv_cmd_t value;
    value         = new_cmd(CMD_EXACT_INSERT);
    value.bank    = BANK_W'(bank);
    value.key     = key;
    value.rule_id = RULE_ID_W'(rule_id);
    value.prio    = PRIO_W'(prio);
    value.action  = action;
    value.timeout = TIMEOUT_W'($urandom);
    run_cmd(value);
  endtask

  task automatic exact_delete(input int unsigned bank, input inv_key_t key);
    inv_cmd_t value;
    value      = new_cmd(CMD_EXACT_DELETE);
    value.bank = BANK_W'(bank);
    value.key  = key;
    run_cmd(value);
  endtask

  task automatic exact_modify(input int unsigned bank, input inv_key_t key, input int unsigned prio,
                              input inv_action_t action);
    inv_cmd_t value;
    int       idx;
    value         = new_cmd(CMD_EXACT_MODIFY);
    value.bank    = BANK_W'(bank);
    value.key     = key;
    idx           = state.find_exact(bank, key);
    value.rule_id = (idx >= 0) ? state.exact[idx].rule_id : '0;
    value.prio    = PRIO_W'(prio);
    value.action  = action;
    value.timeout = TIMEOUT_W'($urandom);
    run_cmd(value);
  endtask

  task automatic tcam_write(input int unsigned slot, input inv_key_t key,
                            input logic [KEY_W-1:0] mask, input int unsigned rule_id,
                            input int unsigned prio, input inv_action_t action, input bit retire_en,
                            input int unsigned retire_slot);
    inv_cmd_t value;
    value             = new_cmd(CMD_TCAM_WRITE);
    value.slot        = TSLOT_W'(slot);
    value.key         = key;
    value.mask        = mask;
    value.rule_id     = RULE_ID_W'(rule_id);
    value.prio        = PRIO_W'(prio);
    value.action      = action;
    value.timeout     = TIMEOUT_W'($urandom);
    value.retire_en   = retire_en;
    value.retire_slot = TSLOT_W'(retire_slot);
    run_cmd(value);
  endtask

  task automatic tcam_modify(input int unsigned slot, input int unsigned prio,
                             input inv_action_t action);
    inv_cmd_t value;
    value         = new_cmd(CMD_TCAM_MODIFY);
    value.slot    = TSLOT_W'(slot);
    value.rule_id = state.tcam.exists(slot) ? state.tcam[slot].rule_id : '0;
    value.prio    = PRIO_W'(prio);
    value.action  = action;
    value.timeout = TIMEOUT_W'($urandom);
    run_cmd(value);
  endtask

  task automatic tcam_delete(input int unsigned slot);
    inv_cmd_t value;
    value         = new_cmd(CMD_TCAM_DELETE);
    value.slot    = TSLOT_W'(slot);
    value.rule_id = state.tcam.exists(slot) ? state.tcam[slot].rule_id : '0;
    run_cmd(value);
  endtask

  function automatic logic [NUM_FIELDS-1:0] field_bit(input inv_field_e field);
    return NUM_FIELDS'(1) << field;
  endfunction

  // care mask of whole fields, IP addresses by prefix
  function automatic logic [KEY_W-1:0] field_mask(input logic [NUM_FIELDS-1:0] fields,
                                                  input int unsigned src_prefix,
                                                  input int unsigned dst_prefix);
    inv_profile_t profile;
    profile            = '0;
    profile.field_en   = fields;
    profile.src_prefix = 8'(src_prefix);
    profile.dst_prefix = 8'(dst_prefix);
    return model_mask(profile);
  endfunction

  task automatic settle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // ===========================================================================
  // worked_example: the example OpenFlow table of five rules and its two
  // packets, from the FlowCache thesis on hybrid flow caching for OpenFlow on
  // FPGAs, section 2.3. Shortened fields are the leading bits of the full
  // field, zero below.
  // ===========================================================================
  localparam logic [NUM_FIELDS-1:0] FIELDS_ALL = ~(NUM_FIELDS'(1) << FLD_FLAGS);

  function automatic inv_key_t example_key(
      input int unsigned in_port, input logic [23:0] eth_src, input logic [23:0] eth_dst,
      input logic [15:0] eth_type, input logic [11:0] vlan_id, input logic [2:0] vlan_pcp,
      input logic [3:0] ip_src, input logic [3:0] ip_dst, input logic [7:0] ip_proto,
      input logic [5:0] ip_tos, input logic [15:0] l4_src, input logic [15:0] l4_dst);
    inv_key_t value;
    value          = '0;
    value.in_port  = 16'(in_port);
    value.eth_src  = {eth_src, 24'h0};
    value.eth_dst  = {eth_dst, 24'h0};
    value.eth_type = eth_type;
    value.vlan_id  = vlan_id;
    value.vlan_pcp = vlan_pcp;
    value.ip_src   = ipv4_mapped({ip_src, 28'h0});
    value.ip_dst   = ipv4_mapped({ip_dst, 28'h0});
    value.ip_proto = ip_proto;
    value.ip_tos   = ip_tos;
    value.l4_src   = l4_src;
    value.l4_dst   = l4_dst;
    return value;
  endfunction

  task automatic test_worked_example();
    inv_key_t                rule_key  [1:5];
    logic        [KEY_W-1:0] rule_mask [1:5];
    inv_action_t             action    [1:5];
    inv_key_t                packet1;
    inv_key_t                packet2;
    inv_key_t                probe_key;
    inv_key_t                mask;

    // rules, wildcards as zero
    rule_key[1] = example_key(1, 24'h0003FF, '0, 16'h8100, 12'd15, '0, 4'b1101, 4'b0000, TCP, 6'd5,
                              16'd5, 16'd68);
    rule_key[2] = example_key(0, 24'h070633, '0, 16'h8000, '0, 3'd3, '0, '0, UDP, '0, 16'd10, '0);
    rule_key[3] = example_key(2, '0, '0, '0, '0, '0, '0, 4'b1100, '0, '0, '0, '0);
    rule_key[4] = example_key(2, '0, '0, '0, '0, '0, '0, 4'b1000, '0, '0, '0, '0);
    rule_key[5] = example_key(
        5,
        24'h1766A4,
        24'h0A99B3,
        16'h8000,
        12'd6,
        3'd1,
        4'b1110,
        4'b0000,
        TCP,
        6'd3,
        16'd22,
        16'd1080
    );

    // ternary masks: the given leading bits of each specified field
    mask = '0;
    mask.in_port = '1;
    mask.eth_src = {24'hFFFFFF, 24'h0};
    mask.eth_type = '1;
    mask.vlan_id = '1;
    mask.ip_src = lead_ones(ipv4_prefix(4));
    mask.ip_dst = lead_ones(ipv4_prefix(3));
    mask.ip_proto = '1;
    mask.ip_tos = '1;
    mask.l4_src = '1;
    mask.l4_dst = '1;
    rule_mask[1] = mask;
    mask = '0;
    mask.eth_src = {24'hFFFFFF, 24'h0};
    mask.eth_type = '1;
    mask.vlan_pcp = '1;
    mask.ip_proto = '1;
    mask.l4_src = '1;
    rule_mask[2] = mask;
    mask = '0;
    mask.in_port = '1;
    mask.ip_dst = lead_ones(ipv4_prefix(2));
    rule_mask[4] = mask;

    packet1 = example_key(2, 24'h0002A0, 24'h003204, 16'h8100, 12'd7, 3'd2, 4'b1000, 4'b1101, TCP,
                          6'd4, 16'd5, 16'd68);
    packet2 = example_key(
        5,
        24'h1766A4,
        24'h0A99B3,
        16'h8000,
        12'd6,
        3'd1,
        4'b1111,
        4'b0000,
        TCP,
        6'd3,
        16'd22,
        16'd1080
    );

    for (int rule = 1; rule <= 5; rule++) action[rule] = random_action();

    // both packets and random keys run while the table is built
    key_pool.delete();
    key_pool.push_back('{value: packet1, mask: '1});
    key_pool.push_back('{value: packet2, mask: '1});
    miss_pct = 20;
    keys_on  = 1'b1;

    // rule 5 is fully specified up to its address prefixes: an exact bank.
    // Rule 3 is in_port with a 3-bit destination prefix: another bank.
    set_profile(0, FIELDS_ALL, ipv4_prefix(3), ipv4_prefix(3));
    set_profile(1, field_bit(FLD_IN_PORT) | field_bit(FLD_IP_DST), 0, ipv4_prefix(3));
    exact_insert(0, rule_key[5], 5, 10, action[5]);
    exact_insert(1, rule_key[3], 3, 30, action[3]);
    tcam_write(0, rule_key[1], rule_mask[1], 1, 40, action[1], 1'b0, 0);
    tcam_write(1, rule_key[2], rule_mask[2], 2, 45, action[2], 1'b0, 0);
    tcam_write(2, rule_key[4], rule_mask[4], 4, 50, action[4], 1'b0, 0);
    check(last_cpl.status == ST_OK, "example rules installed");

    expect_rule(packet1, 1'b1, 3, "packet one");
    expect_rule(packet2, 1'b1, 5, "packet two");

    // neighbours of the two packets
    probe_key        = packet1;
    probe_key.ip_dst = ipv4_mapped({4'b1001, 28'h0});
    expect_rule(probe_key, 1'b1, 4, "packet one to 1001");
    probe_key         = packet1;
    probe_key.in_port = 16'd1;
    expect_rule(probe_key, 1'b0, 0, "packet one from port 1");
    probe_key        = packet2;
    probe_key.ip_src = ipv4_mapped({4'b1101, 28'h0});
    expect_rule(probe_key, 1'b0, 0, "packet two from 1101");
    probe_key        = packet2;
    probe_key.ip_src = ipv4_mapped({4'b1110, 28'h0});
    expect_rule(probe_key, 1'b1, 5, "packet two from 1110");
    probe_key        = rule_key[2];
    probe_key.l4_dst = 16'd53;
    expect_rule(probe_key, 1'b1, 2, "a rule two packet");

    // without rule 3, packet one misses
    exact_delete(1, rule_key[3]);
    expect_rule(packet1, 1'b0, 0, "packet one without rule three");
  endtask

  // ===========================================================================
  // tie_order: equal priorities across banks and the TCAM
  // ===========================================================================
  task automatic test_tie_order();
    inv_key_t                key;
    logic        [KEY_W-1:0] mask_a;
    logic        [KEY_W-1:0] mask_b;
    int unsigned             top;

    key = random_key();
    key_pool.delete();
    key_pool.push_back('{value: key, mask: '1});
    miss_pct = 10;
    keys_on  = 1'b1;

    // a different field set per bank, all of them hold the key
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      set_profile(bank, field_bit(FLD_IN_PORT) | (NUM_FIELDS'(1) << (bank + 1)), FULL_PREFIX,
                  FULL_PREFIX);
    end
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      exact_insert(bank, key, 100 + bank, 7, random_action());
    end
    mask_a = field_mask(field_bit(FLD_IN_PORT), 0, 0);
    mask_b = field_mask(field_bit(FLD_L4_DST), 0, 0);
    tcam_write(9, key, mask_a, 200, 7, random_action(), 1'b0, 0);
    tcam_write(4, key, mask_b, 201, 7, random_action(), 1'b0, 0);

    // lowest bank first, then the lower ternary slot
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      expect_rule(key, 1'b1, 100 + bank, $sformatf("tie with banks %0d and up", bank));
      exact_delete(bank, key);
    end
    expect_rule(key, 1'b1, 201, "tie between ternary slots");
    tcam_delete(4);
    expect_rule(key, 1'b1, 200, "last ternary slot");

    // priority decides before the order
    exact_insert(0, key, 100, 6, random_action());
    expect_rule(key, 1'b1, 200, "higher ternary priority");
    tcam_modify(9, 6, random_action());
    expect_rule(key, 1'b1, 100, "exact before ternary");
    top = NUM_BANKS - 1;
    exact_insert(top, key, 100 + top, 6, random_action());
    expect_rule(key, 1'b1, 100, "lower bank");
    exact_modify(top, key, 8, random_action());
    expect_rule(key, 1'b1, 100 + top, "higher bank priority");
    tcam_write(2, key, mask_b, 202, 8, random_action(), 1'b0, 0);
    expect_rule(key, 1'b1, 100 + top, "exact before ternary at priority 8");
    tcam_modify(2, 9, random_action());
    expect_rule(key, 1'b1, 202, "ternary priority 9");
    tcam_write(1, key, mask_a, 203, 9, random_action(), 1'b0, 0);
    expect_rule(key, 1'b1, 203, "lower ternary slot at priority 9");
    tcam_modify(1, 16'hFFFF, random_action());
    expect_rule(key, 1'b1, 203, "top priority");
    exact_modify(0, key, 16'hFFFF, random_action());
    expect_rule(key, 1'b1, 100, "exact before ternary at top priority");
  endtask

  // ===========================================================================
  // modify_mix: a rule hit on every key cycle changes priority and action
  // ===========================================================================
  task automatic test_modify_mix();
    inv_key_t                key;
    logic        [KEY_W-1:0] mask_a;
    logic        [KEY_W-1:0] mask_b;
    int unsigned             exact_prios[4] = '{10, 22, 30, 40};
    int unsigned             tcam_prios [4] = '{5, 21, 26, 35};
    int unsigned             rounds;

    if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;
    key = random_key();
    key_pool.delete();
    key_pool.push_back('{value: key, mask: '1});
    miss_pct = 0;
    keys_on  = 1'b1;

    set_profile(0, FIELDS_ALL, FULL_PREFIX, FULL_PREFIX);
    exact_insert(0, key, 10, 30, random_action());
    mask_a = field_mask(field_bit(FLD_IP_SRC) | field_bit(FLD_IP_DST), ipv4_prefix(24),
                        ipv4_prefix(24));
    mask_b = field_mask(field_bit(FLD_L4_SRC), 0, 0);
    tcam_write(3, key, mask_a, 11, 20, random_action(), 1'b0, 0);
    tcam_write(5, key, mask_b, 12, 25, random_action(), 1'b0, 0);

    for (int unsigned round = 0; round < rounds; round++) begin
      case ($urandom_range(
          2
      ))
        0: exact_modify(0, key, exact_prios[$urandom_range(3)], random_action());
        1: tcam_modify(3, tcam_prios[$urandom_range(3)], random_action());
        default: tcam_modify(5, tcam_prios[$urandom_range(3)], random_action());
      endcase
    end
    check(early_commits > 0, "some keys saw a modify before its completion");
  endtask

  // ===========================================================================
  // delete_drain: removal completes after every older key has retired
  // ===========================================================================
  task automatic test_delete_drain();
    inv_key_t                key;
    logic        [KEY_W-1:0] mask_a;
    int unsigned             rule_exact;
    int unsigned             slot_live;
    int unsigned             slot_free;
    int unsigned             rounds;

    if (!$value$plusargs("rounds=%d", rounds)) rounds = 12;
    key = random_key();
    key_pool.delete();
    key_pool.push_back('{value: key, mask: '1});
    miss_pct = 10;
    keys_on  = 1'b1;

    set_profile(0, FIELDS_ALL, FULL_PREFIX, FULL_PREFIX);
    mask_a = field_mask(field_bit(FLD_ETH_DST) | field_bit(FLD_VLAN_ID), 0, 0);
    tcam_write(7, key, mask_a, 70, 20, random_action(), 1'b0, 0);
    tcam_write(8, key, mask_a, 80, 10, random_action(), 1'b0, 0);
    slot_live  = 7;
    slot_free  = 9;

    // rule IDs come back at once after each removal
    rule_exact = 50;
    for (int unsigned round = 0; round < rounds; round++) begin
      exact_insert(0, key, rule_exact, 30, random_action());
      expect_rule(key, 1'b1, rule_exact, "exact rule installed");
      exact_delete(0, key);
      expect_rule(key, 1'b1, 70 + round, "ternary rule after the exact delete");

      // move the ternary rule to a free slot and reuse the retired ID
      tcam_write(slot_free, key, mask_a, 71 + round, 20, random_action(), 1'b1, slot_live);
      exact_insert(0, key, 70 + round, 30, random_action());
      expect_rule(key, 1'b1, 70 + round, "reused rule ID");
      exact_delete(0, key);
      {slot_live, slot_free} = {slot_free, slot_live};
    end
    tcam_delete(8);
    tcam_delete(slot_live);
    expect_rule(key, 1'b0, 0, "all rules removed");
    check(drained_deletes > 0, "some removals waited for keys in flight");
  endtask

  // ===========================================================================
  // bank_full: inserts until FULL, then the tables are unchanged and later
  // commands complete
  // ===========================================================================
  task automatic expect_model(input inv_key_t key, input string what);
    model_result_t value;
    model_result_t want;
    want = state.lookup(key);
    probe(key, value);
    check(
        value.hit == want.hit && (!want.hit || (value.rule_id == want.rule_id
          && value.prio == want.prio && value.action == want.action)),
        $sformatf(
        "%s: got %s, model %s",
        what,
        fmt_result(
            value.hit, value.rule_id, value.prio, value.action
        ),
        fmt_result(
            want.hit, want.rule_id, want.prio, want.action
        )
        ));
  endtask

  // every exact and ternary rule still hits as the model says
  task automatic expect_all_rules(input string what);
    inv_key_t keys[$];
    foreach (state.exact[idx]) begin
      keys.push_back(fill_key(
                     state.exact[idx].key, model_mask(state.profile[state.exact[idx].bank])));
    end
    foreach (state.tcam[slot])
      keys.push_back(fill_key(state.tcam[slot].value, state.tcam[slot].mask));
    foreach (keys[idx]) expect_model(keys[idx], $sformatf("%s, rule key %0d", what, idx));
  endtask

  task automatic expect_status(input inv_status_e status, input string what);
    check(last_cpl.status == status, $sformatf(
          "%s: status %s, expected %s", what, last_cpl.status.name(), status.name()));
  endtask

  // the check key of the specification, built from its field values
  function automatic inv_key_t crc_check_key();
    inv_key_t value;
    value          = '0;
    value.in_port  = 16'd1;
    value.eth_type = 16'h0800;
    value.ip_src   = ipv4_mapped(32'h0A00_0001);
    value.ip_dst   = ipv4_mapped(32'h0A00_0002);
    value.ip_proto = UDP;
    value.l4_src   = 16'd1234;
    value.l4_dst   = 16'd80;
    return value;
  endfunction

  task automatic test_bank_full();
    inv_key_t           crowd       [$];
    inv_key_t           key;
    inv_key_t           refused;
    logic        [31:0] crc;
    int unsigned        rule_next;
    int unsigned        fill_bank;
    int unsigned        fill_on;
    int unsigned        full_before;
    int unsigned        tag_full;
    int unsigned        refused_row;

    crc = key_crc(32'h1234_5678, crc_check_key());
    check(crc == 32'h3D14_8B04 && crc[9:0] == 10'h304 && crc[25:16] == 10'h114,
          "model CRC gives the check value and buckets of the specification");
    pool_from_model = 1'b1;
    keys_on         = 1'b1;
    rule_next       = 100;

    // bank 0 takes every field, so l4_src and l4_dst can steer its hash
    set_profile(0, FIELDS_ALL, FULL_PREFIX, FULL_PREFIX);
    for (int unsigned bank = 1; bank < NUM_BANKS; bank++) begin
      set_profile(bank, FIELDS_ALL, FULL_PREFIX, FULL_PREFIX);
      exact_insert(bank, random_key(), rule_next, 5, random_action());
      rule_next++;
    end

    // one more key than the two buckets and the stash of one bucket pair hold
    key = state.bank_key(0, random_key());
    crc = key_crc(state.profile[0].seed, key);
    for (int unsigned index = 0; index <= PLACES; index++) begin
      key = key_with_crc(state.profile[0].seed, state.bank_key(0, random_key()), crc);
      check(key_crc(state.profile[0].seed, key) == crc, "crowd key has the chosen CRC");
      crowd.push_back(key);
    end
    refused = crowd[PLACES];
    tcam_write(0, refused, field_mask(field_bit(FLD_IP_DST), 0, ipv4_prefix(24)), rule_next, 3,
               random_action(),
               1'b0, 0);
    rule_next++;

    for (int unsigned index = 0; index < PLACES; index++) begin
      exact_insert(0, crowd[index], rule_next, 10, random_action());
      rule_next++;
      expect_status(ST_OK, $sformatf("crowd insert %0d", index));
    end
    check(state.surely_full(0, refused), "model: the bucket pair and the stash are full");

    // the insert that finds no room
    full_before = full_count;
    tag_full    = tag_next;
    exact_insert(0, refused, rule_next, 10, random_action());
    expect_status(ST_FULL, "insert into a full bucket pair");
    check(last_cpl.tag == TAG_W'(tag_full) && last_cpl.opcode == CMD_EXACT_INSERT,
          "FULL completion names the refused command");
    check(full_count == full_before + 1, "one FULL completion");

    // nothing changed, and the refused key finds only the ternary rule
    expect_model(refused, "refused key");
    check(!state.lookup(refused).hit || state.lookup(refused).rule_id != RULE_ID_W'(rule_next),
          "model keeps the refused rule out");
    expect_all_rules("after FULL");

    // later commands on the same bucket pair and elsewhere
    exact_insert(0, refused, rule_next, 10, random_action());
    expect_status(ST_FULL, "repeated insert");
    exact_insert(0, crowd[3], rule_next, 10, random_action());
    expect_status(ST_EXISTS, "insert of a stored key");
    exact_modify(0, crowd[5], 12, random_action());
    expect_status(ST_OK, "modify in the full bucket pair");
    exact_delete(0, crowd[7]);
    expect_status(ST_OK, "delete in the full bucket pair");
    exact_insert(0, refused, rule_next, 10, random_action());
    expect_status(ST_OK, "insert after a delete freed a place");
    rule_next++;
    expect_model(refused, "refused key, inserted");
    tcam_delete(0);
    expect_status(ST_OK, "ternary delete");
    exact_insert(NUM_BANKS - 1, random_key(), rule_next, 5, random_action());
    expect_status(ST_OK, "insert into another bank");
    rule_next++;
    expect_all_rules("after the later commands");

    // +fill: a bank filled with random keys until its first FULL
    if (!$value$plusargs("fill=%d", fill_on)) fill_on = 0;
    if (fill_on != 0) begin
      fill_bank = NUM_BANKS - 1;
      do begin
        key = random_key();
        exact_insert(fill_bank, key, rule_next, 5, random_action());
        if (last_cpl.status == ST_OK) rule_next++;
        check(rule_next < RULE_IDS, "fill ran out of rule IDs");
      end while (last_cpl.status == ST_OK && rule_next < RULE_IDS);
      expect_status(ST_FULL, "fill ends with FULL");
      check(state.bank_count(fill_bank) * 10 >= BANK_ENTRIES * 9, $sformatf(
            "%0d of %0d entries before the first FULL", state.bank_count(fill_bank), BANK_ENTRIES));
      $display("bank_full: bank %0d held %0d of %0d entries at its first FULL", fill_bank,
               state.bank_count(fill_bank), BANK_ENTRIES);
      refused = key;
      expect_model(refused, "refused fill key");
      expect_all_rules("after the fill");

      // removing the keys of one bucket of the refused key makes room
      refused_row = state.row_a(fill_bank, state.bank_key(fill_bank, refused));
      for (int idx = state.exact.size() - 1; idx >= 0; idx--) begin
        if (state.exact[idx].bank == fill_bank && state.exact[idx].row_a == refused_row) begin
          exact_delete(fill_bank, state.exact[idx].key);
          expect_status(ST_OK, "delete in the refused key's bucket");
        end
      end
      check(state.places_taken_bound(fill_bank, refused) < PLACES,
            "model: room for the refused key");
      exact_insert(fill_bank, refused, rule_next, 5, random_action());
      expect_status(ST_OK, "refused key after its bucket was emptied");
      expect_model(refused, "refused fill key, inserted");
    end
    check(full_count == full_before + 2 + fill_on, $sformatf("%0d FULL completions", full_count));
  endtask

  // ===========================================================================
  // random_mixed: random rules and commands against a full key stream
  // ===========================================================================
  int unsigned free_rules[$];

  function automatic int unsigned take_rule();
    int unsigned idx;
    // half the time the most recently freed ID, to reuse IDs early
    idx = $urandom_range(1) ? 0 : $urandom_range(free_rules.size() - 1);
    take_rule = free_rules[idx];
    free_rules.delete(idx);
  endfunction

  // any length, an IPv4 length or one of the edge lengths
  function automatic int unsigned random_prefix();
    int unsigned edges[6] = '{0, 1, 64, 96, 127, 128};
    case ($urandom_range(2))
      0:       return $urandom_range(LONGEST_PREFIX);
      1:       return ipv4_prefix($urandom_range(32));
      default: return edges[$urandom_range(5)];
    endcase
  endfunction

  function automatic inv_profile_t random_profile();
    inv_profile_t value;
    value            = '0;
    value.field_en   = NUM_FIELDS'($urandom) | field_bit(FLD_IN_PORT);
    value.src_prefix = 8'(random_prefix());
    value.dst_prefix = 8'(random_prefix());
    value.seed       = $urandom;
    return value;
  endfunction

  function automatic logic [KEY_W-1:0] random_mask();
    logic [KEY_W-1:0] value;
    case ($urandom_range(
        3
    ))
      0:
      value = field_mask(NUM_FIELDS'($urandom) & NUM_FIELDS'($urandom), random_prefix(),
                         random_prefix());
      1: value = random_key() & random_key() & random_key();
      2: value = field_mask(field_bit(FLD_IP_DST), 0, ipv4_prefix($urandom_range(1, 32)));
      default: value = field_mask(field_bit(FLD_IN_PORT) | field_bit(FLD_L4_DST), 0, 0);
    endcase
    return value;
  endfunction

  task automatic random_command();
    inv_cmd_t    value;
    int unsigned choice;
    int unsigned slots      [$];
    int unsigned free_slots [$];
    int          idx;
    int unsigned tcam_limit;
    bit          took;

    tcam_limit = (TCAM_ENTRIES < 48) ? TCAM_ENTRIES : 48;
    foreach (state.tcam[slot]) slots.push_back(slot);
    for (int unsigned slot = 0; slot < tcam_limit; slot++) begin
      if (!state.tcam.exists(slot)) free_slots.push_back(slot);
    end
    choice = $urandom_range(99);
    took   = 1'b0;

    if (choice < 28 && state.exact.size() < 20 * NUM_BANKS) begin
      // insert, the key often shares a TCAM rule's value
      value      = new_cmd(CMD_EXACT_INSERT);
      value.bank = BANK_W'($urandom_range(NUM_BANKS - 1));
      value.key  = random_key();
      if (slots.size() > 0 && $urandom_range(1)) begin
        idx       = int'(slots[$urandom_range(slots.size()-1)]);
        value.key = fill_key(state.tcam[idx].value, state.tcam[idx].mask);
      end
      value.rule_id = RULE_ID_W'(take_rule());
      took          = 1'b1;
      value.prio    = PRIO_W'($urandom_range(15));
      value.action  = random_action();
      value.timeout = TIMEOUT_W'($urandom);
    end else if (choice < 40 && state.exact.size() > 0) begin
      idx        = $urandom_range(state.exact.size() - 1);
      value      = new_cmd(CMD_EXACT_DELETE);
      value.bank = BANK_W'(state.exact[idx].bank);
      value.key  = fill_key(state.exact[idx].key, model_mask(state.profile[value.bank]));
    end else if (choice < 52 && state.exact.size() > 0) begin
      idx           = $urandom_range(state.exact.size() - 1);
      value         = new_cmd(CMD_EXACT_MODIFY);
      value.bank    = BANK_W'(state.exact[idx].bank);
      value.key     = fill_key(state.exact[idx].key, model_mask(state.profile[value.bank]));
      value.rule_id = state.exact[idx].rule_id;
      value.prio    = PRIO_W'($urandom_range(15));
      value.action  = random_action();
      value.timeout = TIMEOUT_W'($urandom);
    end else if (choice < 66 && free_slots.size() > 0) begin
      value = new_cmd(CMD_TCAM_WRITE);
      value.slot = TSLOT_W'(free_slots[$urandom_range(free_slots.size()-1)]);
      value.mask = random_mask();
      value.key = (state.exact.size() > 0 && $urandom_range(1)) ?
          state.exact[$urandom_range(state.exact.size()-1)].key : random_key();
      value.rule_id = RULE_ID_W'(take_rule());
      took = 1'b1;
      value.prio = PRIO_W'($urandom_range(15));
      value.action = random_action();
      value.timeout = TIMEOUT_W'($urandom);
      if (slots.size() > 0 && $urandom_range(3) == 0) begin
        value.retire_en   = 1'b1;
        value.retire_slot = TSLOT_W'(slots[$urandom_range(slots.size()-1)]);
      end
    end else if (choice < 76 && slots.size() > 0) begin
      value         = new_cmd(CMD_TCAM_MODIFY);
      value.slot    = TSLOT_W'(slots[$urandom_range(slots.size()-1)]);
      value.rule_id = state.tcam[value.slot].rule_id;
      value.prio    = PRIO_W'($urandom_range(15));
      value.action  = random_action();
      value.timeout = TIMEOUT_W'($urandom);
    end else if (choice < 86 && slots.size() > 0) begin
      value         = new_cmd(CMD_TCAM_DELETE);
      value.slot    = TSLOT_W'(slots[$urandom_range(slots.size()-1)]);
      value.rule_id = state.tcam[value.slot].rule_id;
    end else begin
      // refused commands leave every table as it was
      case ($urandom_range(
          6
      ))
        0: begin
          value = new_cmd(CMD_EXACT_INSERT);
          if (state.exact.size() > 0) begin
            idx        = $urandom_range(state.exact.size() - 1);
            value.bank = BANK_W'(state.exact[idx].bank);
            value.key  = fill_key(state.exact[idx].key, model_mask(state.profile[value.bank]));
          end else begin
            value.bank = BAD_BANK_OK ? BANK_W'(NUM_BANKS) : '0;
            value.key  = random_key();
          end
          value.rule_id = BAD_BANK_OK ? RULE_ID_W'(free_rules[0]) : RULE_ID_W'(RULE_IDS);
        end
        1: begin
          value      = new_cmd(CMD_EXACT_DELETE);
          value.bank = BANK_W'($urandom_range(NUM_BANKS - 1));
          value.key  = random_key();
        end
        2: begin
          value      = new_cmd(CMD_EXACT_MODIFY);
          value.bank = BANK_W'($urandom_range(NUM_BANKS - 1));
          value.key  = random_key();
        end
        3: begin
          value = new_cmd(CMD_TCAM_WRITE);
          value.slot = (slots.size() > 0) ? TSLOT_W'(slots[0]) : TSLOT_W'(TCAM_ENTRIES);
          value.rule_id = (slots.size() > 0 || BAD_SLOT_OK) ? RULE_ID_W'(free_rules[0])
                                                            : RULE_ID_W'(RULE_IDS);
          value.mask = random_mask();
        end
        4: begin
          value      = new_cmd(CMD_TCAM_DELETE);
          value.slot = (free_slots.size() > 0) ? TSLOT_W'(free_slots[0]) : TSLOT_W'(tcam_limit);
        end
        5: begin
          value         = new_cmd(CMD_EXACT_INSERT);
          value.bank    = BANK_W'($urandom_range(NUM_BANKS - 1));
          value.key     = random_key();
          value.rule_id = RULE_ID_W'(RULE_IDS + $urandom_range(100));
        end
        default: begin
          value         = new_cmd(CMD_PROFILE_SET);
          value.profile = random_profile();
          if (state.exact.size() > 0) begin
            value.bank = BANK_W'(state.exact[0].bank);
          end else if (BAD_BANK_OK) begin
            value.bank = BANK_W'(NUM_BANKS);
          end else begin
            value.profile.dst_prefix = 8'(LONGEST_PREFIX + 1 + $urandom_range(126));
          end
        end
      endcase
    end

    run_cmd(value);

    // return IDs of refused inserts and writes, and of removed rules
    if (took && last_cpl.status != ST_OK) free_rules.push_back(value.rule_id);
    foreach (win_removed[idx]) begin
      if (last_cpl.status == ST_OK && !state.rule_in_use(win_removed[idx])) begin
        free_rules.push_front(win_removed[idx]);
      end
    end
  endtask

  task automatic test_random_mixed();
    int unsigned commands;

    if (!$value$plusargs("commands=%d", commands)) commands = 500;
    random_setup();
    load_schedule = 1'b1;
    for (int unsigned count = 0; count < commands; count++) begin
      random_command();
    end
    check(status_count.exists(int'(ST_OK)) && status_count.exists(int'(ST_NOT_FOUND)
          ) && status_count.exists(int'(ST_BUSY)), $sformatf(
          "commands of each outcome ran: OK %0d, NOT_FOUND %0d, BUSY %0d",
          status_count.exists(int'(ST_OK)) ? status_count[int'(ST_OK)] : 0,
          status_count.exists(int'(ST_NOT_FOUND)) ? status_count[int'(ST_NOT_FOUND)] : 0,
          status_count.exists(int'(ST_BUSY)) ? status_count[int'(ST_BUSY)] : 0));
    check(early_commits > 0, "some keys saw a command before its completion");
  endtask

  // ===========================================================================
  // other_opcode: NOP and the undefined opcodes among random commands under
  // keys; each completes BAD_ARG at once and changes no table
  // ===========================================================================
  task automatic test_other_opcode();
    inv_cmd_t    value;
    int unsigned commands;
    int unsigned issued;

    if (!$value$plusargs("commands=%d", commands)) commands = 200;
    random_setup();
    load_schedule = 1'b1;
    issued        = 0;
    for (int unsigned count = 0; count < commands; count++) begin
      random_command();
      if (count % 10 == 9) begin
        value        = new_cmd(CMD_NOP);
        value.opcode = (issued % 8 == 0) ? CMD_NOP : inv_opcode_e'(4'(9 + issued % 7));
        value.key    = random_key();
        value.slot   = TSLOT_W'($urandom_range(TCAM_ENTRIES - 1));
        run_cmd(value);
        issued++;
      end
    end
    check(issued > 0 && status_count.exists(int'(ST_BAD_ARG))
          && status_count[int'(ST_BAD_ARG)] >= issued, "every other opcode completed BAD_ARG");
  endtask

  task automatic random_setup();
    free_rules.delete();
    for (int unsigned rule = 0; rule < 400; rule++) begin
      free_rules.push_back((rule * 7919 + 13) % RULE_IDS);
    end
    pool_from_model = 1'b1;
    keys_on         = 1'b1;

    set_profile(0, FIELDS_ALL, FULL_PREFIX, FULL_PREFIX);
    set_profile(1, field_bit(FLD_IP_SRC) | field_bit(FLD_IP_DST) | field_bit(FLD_IP_PROTO),
                ipv4_prefix(24), ipv4_prefix(16));
    for (int unsigned bank = 2; bank < NUM_BANKS; bank++) begin
      inv_cmd_t value;
      value         = new_cmd(CMD_PROFILE_SET);
      value.bank    = BANK_W'(bank);
      value.profile = random_profile();
      run_cmd(value);
    end
  endtask

  // ===========================================================================
  // reset_mid: reset with keys and a command in flight, then a key and a
  // command in the first ready cycle
  // ===========================================================================
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    expect_q.delete();
    for (int src = 0; src < NUM_SRCS; src++) begin
      flight_q[src].delete();
      retire_due[src].delete();
    end
    deleted_at.delete();
    cmd_req    = 1'b0;
    cmd_active = 1'b0;
    op_serving = 1'b0;
    state      = new(NUM_BANKS, BANK_ENTRIES, TCAM_ENTRIES);
    next       = state.clone();
    ready_seen = 1'b0;
    first_key  = -1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic test_reset_mid();
    inv_cmd_t    value;
    int unsigned commands;

    if (!$value$plusargs("commands=%d", commands)) commands = 60;
    for (int unsigned round = 0; round < 3; round++) begin
      random_setup();
      for (int unsigned count = 0; count < commands; count++) random_command();

      // a ternary write with its rule op open when the reset hits
      value         = new_cmd(CMD_TCAM_WRITE);
      value.slot    = TSLOT_W'(TCAM_ENTRIES - 1);
      value.key     = random_key();
      value.mask    = random_mask();
      value.rule_id = RULE_ID_W'(take_rule());
      value.prio    = PRIO_W'($urandom_range(15));
      value.action  = random_action();
      cmd_next      = value;
      cmd_accepted  = 1'b0;
      cmd_hold      = 1'b1;
      cmd_req       = 1'b1;
      while (!cmd_active) @(posedge clk);
      settle($urandom_range(1, 40));
      check(expect_q.size() > 0, "keys in flight at the reset");
      apply_reset();

      // offered from the first cycle out of reset, taken once the tables are
      // swept; nothing of the old tables survives
      value        = new_cmd(CMD_EXACT_INSERT);
      value.key    = random_key();
      value.prio   = PRIO_W'($urandom_range(15));
      value.action = random_action();
      cmd_next     = value;
      cmd_accepted = 1'b0;
      cmd_hold     = 1'b0;
      cmd_req      = 1'b1;
      while (cmd_req) @(posedge clk);
      check(ready_seen && win.accept == ready_rise, "command accepted in the first ready cycle");
      check(first_key == ready_rise, "key issued in the first ready cycle");
      check(last_cpl.status == ST_OK, "insert after reset");
      exact_delete(0, value.key);
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string test;

    if (!$value$plusargs("test=%s", test)) test = "random_mixed";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("retire_lat0=%d", retire_lat[0])) retire_lat[0] = 4;
    if (!$value$plusargs("retire_lat1=%d", retire_lat[1])) retire_lat[1] = 9;
    if (!$value$plusargs("op_delay=%d", op_delay_max)) op_delay_max = 6;

    checks          = 0;
    errors          = 0;
    cycle           = 0;
    tag_next        = '0;
    keys_on         = 1'b0;
    ready_seen      = 1'b0;
    first_key       = -1;
    pool_from_model = 1'b0;
    load_schedule   = 1'b0;
    key_pct         = 100;
    key_reserve     = 3;
    miss_pct        = 10;
    probe_sent      = 0;
    probe_done      = 0;
    cmd_req         = 1'b0;
    cmd_active      = 1'b0;
    op_serving      = 1'b0;
    early_commits   = 0;
    full_count      = 0;
    drained_deletes = 0;
    window_count    = 0;
    results_seen    = 0;
    hits_seen       = 0;
    key_valid       = 1'b0;
    key_req         = '0;
    cmd_valid       = 1'b0;
    cmd             = '0;
    rule_op_done    = 1'b0;
    retire          = '0;
    for (int src = 0; src < NUM_SRCS; src++) seq_next[src] = '0;
    state = new(NUM_BANKS, BANK_ENTRIES, TCAM_ENTRIES);
    next  = state.clone();

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    while (!ready) @(posedge clk);
    $display("tables ready at cycle %0d", cycle);

    case (test)
      "worked_example": test_worked_example();
      "tie_order":      test_tie_order();
      "modify_mix":     test_modify_mix();
      "delete_drain":   test_delete_drain();
      "random_mixed":   test_random_mixed();
      "reset_mid":      test_reset_mid();
      "other_opcode":   test_other_opcode();
      "bank_full":      test_bank_full();
      default: begin
        $display("TEST FAILED unknown test %s", test);
        $fatal(1);
      end
    endcase

    // drain every key and retirement
    keys_on = 1'b0;
    for (int wait_cycles = 0; wait_cycles < 1000; wait_cycles++) begin
      @(posedge clk);
      if (expect_q.size() == 0 && flight_q[0].size() == 0 && flight_q[1].size() == 0) break;
    end
    check(expect_q.size() == 0, "every key has its result");
    check(flight_q[0].size() == 0 && flight_q[1].size() == 0, "every key has retired");
    check(!cmd_active, "no command left open");
    check(results_seen > 0 && hits_seen > 0, "keys ran and hit");

    $display("%s: %0d results, %0d hits, %0d commands, %0d early commits, cycle %0d", test,
             results_seen, hits_seen, window_count, early_commits, cycle);
    inv_tb_pkg::report_verdict(checks, errors);
  end

endmodule
