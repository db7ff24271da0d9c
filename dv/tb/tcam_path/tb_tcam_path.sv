// =============================================================================
// tb_tcam_path.sv : ternary lookup path and update engine test
// =============================================================================

`timescale 1ns / 1ps

module tb_tcam_path
  import inv_pkg::*;
  import tcam_ref_pkg::*;
#(
    parameter int unsigned NUM_BANKS       = 4,
    parameter int unsigned BANK_ENTRIES    = 8192,
    parameter int unsigned TCAM_ENTRIES    = 512,
    parameter int unsigned TCAM_SLICE_BITS = 8
);

  localparam int unsigned RULE_IDS = NUM_BANKS * BANK_ENTRIES + TCAM_ENTRIES;
  localparam int unsigned ENTRIES = TCAM_ENTRIES;
  localparam int unsigned UPDATE_BOUND = 1024;
  localparam int unsigned RING = 16;
  localparam int unsigned CMD_TIMEOUT = 20000;
  localparam int unsigned FLOWS = 4;

  // IPv4 addresses in the key are IPv4-mapped IPv6 addresses
  localparam logic [95:0] IPV4_MAPPED = {80'h0, 16'hFFFF};
  localparam int unsigned IPV4_PREFIX_BASE = 96;

  // ===========================================================================
  // Clock, reset, checks
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  longint unsigned cyc;
  longint unsigned max_cycles;
  int unsigned     checks;
  int unsigned     errors;

  function automatic void check(input bit cond, input string what);
    checks++;
    if (!cond) begin
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, what);
    end
  endfunction

  // ===========================================================================
  // Device
  // ===========================================================================
  logic                          ready;
  logic                          key_valid;
  inv_key_t                      key;
  inv_tcam_hit_t                 hit;
  logic                          cmd_valid;
  inv_cmd_t                      cmd;
  logic                          cmd_done;
  inv_status_e                   cmd_status;
  logic          [         63:0] cmd_data;
  logic                          slot_req;
  logic                          slot_gnt;
  logic                          slot_act;
  logic          [RULE_ID_W-1:0] slot_rule;
  logic                          slot_drain;
  logic                          rule_op_valid;
  inv_rule_op_t                  rule_op;
  logic                          rule_op_done;

  // grant only in keyless cycles, as the lookup issue stage does
  assign slot_gnt = slot_req && !key_valid;

  inv_tcam_path #(
      .TCAM_ENTRIES   (TCAM_ENTRIES),
      .TCAM_SLICE_BITS(TCAM_SLICE_BITS),
      .RULE_IDS       (RULE_IDS)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ready_o        (ready),
      .key_valid_i    (key_valid),
      .key_i          (key),
      .hit_o          (hit),
      .cmd_valid_i    (cmd_valid),
      .cmd_i          (cmd),
      .cmd_done_o     (cmd_done),
      .cmd_status_o   (cmd_status),
      .cmd_data_o     (cmd_data),
      .slot_req_o     (slot_req),
      .slot_gnt_i     (slot_gnt),
      .slot_act_o     (slot_act),
      .slot_rule_o    (slot_rule),
      .slot_drain_o   (slot_drain),
      .rule_op_valid_o(rule_op_valid),
      .rule_op_o      (rule_op),
      .rule_op_done_i (rule_op_done)
  );

  // atomicity property of the formal proof, here at full size
  tcam_atomic_check #(
      .ENTRIES (ENTRIES),
      .KEY_BITS(KEY_W)
  ) u_atomic (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .key_valid_i(key_valid),
      .key_i      (key),
      .hit_i      (hit),
      .cmd_valid_i(cmd_valid),
      .cmd_i      (cmd),
      .slot_gnt_i (slot_gnt)
  );

  tcam_model model;

  // ===========================================================================
  // Traffic
  // ===========================================================================
  typedef enum int {
    TRAFFIC_NONE,
    TRAFFIC_TWO_OF_THREE,
    TRAFFIC_EVERY,
    TRAFFIC_RANDOM
  } traffic_e;

  typedef enum int {
    KEYS_MIXED,
    KEYS_CONSTANT,
    KEYS_FLOWS,
    KEYS_HALVES
  } keys_e;

  traffic_e          traffic;
  keys_e             key_source;
  int unsigned       traffic_pct;
  bits_t             constant_key;
  bits_t             flow_key     [FLOWS];
  int unsigned       flow_count;
  int unsigned       flow_next;
  logic        [1:0] tag_now;
  bit                reset_ending;
  bit                half_pattern [    $];

  // A halves key sets the low bit of every slice, which picks the half RAM
  // the slice reads, from the pattern entry of its key cycle.
  function automatic bits_t halves_key(input longint unsigned cycle);
    bits_t value;
    bit    half;
    half  = half_pattern[((cycle/3)*2+(cycle%3))%half_pattern.size()];
    value = tcam_random::bits();
    for (int unsigned slice = 0; slice < KEY_W / TCAM_SLICE_BITS; slice++) begin
      value[slice*TCAM_SLICE_BITS] = half;
    end
    return value;
  endfunction

  // mixed keys mostly hit a valid rule, the rest are random
  function automatic bits_t next_key(input longint unsigned cycle, output logic [1:0] tag);
    tag = '0;
    if (key_source == KEYS_CONSTANT) return constant_key;
    if (key_source == KEYS_HALVES) return halves_key(cycle);
    if (key_source == KEYS_FLOWS) begin
      int unsigned index;
      index     = flow_next;
      flow_next = (flow_next + 1 == flow_count) ? 0 : flow_next + 1;
      tag       = 2'(index + 1);
      return flow_key[index];
    end
    if ($urandom_range(99) < 65 && model.valid_list.size() > 0) begin
      return model.hit_key(model.valid_slot());
    end
    return tcam_random::bits();
  endfunction

  function automatic bit key_in_cycle(input longint unsigned cycle);
    case (traffic)
      TRAFFIC_TWO_OF_THREE: return (cycle % 3) != 2;
      TRAFFIC_EVERY:        return 1'b1;
      TRAFFIC_RANDOM:       return $urandom_range(99) < traffic_pct;
      default:              return 1'b0;
    endcase
  endfunction

  // ===========================================================================
  // Tracked flows
  // ===========================================================================
  // A tracked key sees its old result, then its new result, never anything
  // else and never the old one again once the new one was seen.
  bit            track_on      [FLOWS];
  inv_tcam_hit_t track_old     [FLOWS];
  inv_tcam_hit_t track_new     [FLOWS];
  bit            track_moved   [FLOWS];
  int unsigned   track_seen_old[FLOWS];
  int unsigned   track_seen_new[FLOWS];

  function automatic void track_set(input int unsigned flow, input inv_tcam_hit_t old_result,
                                    input inv_tcam_hit_t new_result);
    track_on[flow]       = 1'b1;
    track_old[flow]      = old_result;
    track_new[flow]      = new_result;
    track_moved[flow]    = 1'b0;
    track_seen_old[flow] = 0;
    track_seen_new[flow] = 0;
  endfunction

  function automatic void track_observe(input int unsigned flow, input inv_tcam_hit_t result);
    if (!track_on[flow]) return;
    if (result == track_new[flow]) begin
      track_moved[flow] = 1'b1;
      track_seen_new[flow]++;
    end else if (result == track_old[flow] && !track_moved[flow]) begin
      track_seen_old[flow]++;
    end else begin
      check(1'b0, $sformatf(
            "flow %0d: hit=%0b slot=%0d rule=%0d prio=%0d is not the %s result",
            flow,
            result.hit,
            result.slot,
            result.rule_id,
            result.prio,
            track_moved[flow] ? "new" : "old or new"
            ));
    end
  endfunction

  // ===========================================================================
  // Command expectations
  // ===========================================================================
  typedef struct {
    inv_rule_op_e         kind;
    logic [RULE_ID_W-1:0] rule_id;
    logic [TIMEOUT_W-1:0] timeout;
    bit                   check_timeout;
    bit                   before_grant;
  } exp_op_t;

  typedef struct {
    inv_rule_op_t    op;
    longint unsigned first;
    longint unsigned done;
  } seen_op_t;

  bit                              cmd_active;
  inv_status_e                     exp_status;
  exp_op_t                         exp_ops       [$];
  bit                              exp_act;
  logic            [RULE_ID_W-1:0] exp_slot_rule;
  bit                              exp_drain;
  seen_op_t                        seen_ops      [$];
  int unsigned                     grants;
  longint unsigned                 grant_cycle;

  // expectations come from the model before the command starts
  function automatic void expect_command(input inv_cmd_t command);
    int unsigned slot;
    int unsigned retire;
    slot = 32'(command.slot);
    retire = 32'(command.retire_slot);
    exp_status = model.expected_status(command);
    exp_ops.delete();
    seen_ops.delete();
    grants    = 0;
    exp_act   = 1'b0;
    exp_drain = 1'b0;
    if (exp_status != ST_OK) return;
    case (command.opcode)
      CMD_TCAM_WRITE: begin
        exp_ops.push_back('{RULE_PREP, command.rule_id, command.timeout, 1'b1, 1'b1});
        // retiring an invalid slot has no effect, but the write still drains
        if (command.retire_en && model.valid[retire]) begin
          exp_ops.push_back('{RULE_DEACTIVATE, model.rule[retire], '0, 1'b0, 1'b0});
        end
        exp_act       = 1'b1;
        exp_slot_rule = command.rule_id;
        exp_drain     = command.retire_en;
      end
      CMD_TCAM_MODIFY: begin
        exp_ops.push_back('{RULE_TIMEOUT, model.rule[slot], command.timeout, 1'b1, 1'b1});
        exp_act       = 1'b1;
        exp_slot_rule = model.rule[slot];
      end
      default: begin
        exp_ops.push_back('{RULE_DEACTIVATE, model.rule[slot], '0, 1'b0, 1'b0});
        exp_drain = 1'b1;
      end
    endcase
  endfunction

  function automatic void finish_command();
    check(cmd_status == exp_status, $sformatf(
          "status %s, expected %s", cmd_status.name(), exp_status.name()));
    check(cmd_data == '0, "cmd_data_o is zero");
    check(grants == ((exp_status == ST_OK) ? 1 : 0), $sformatf(
          "%0d slots granted for status %s", grants, exp_status.name()));
    check(seen_ops.size() == exp_ops.size(), $sformatf(
          "%0d side effects, expected %0d", seen_ops.size(), exp_ops.size()));
    foreach (exp_ops[index]) begin
      if (index >= seen_ops.size()) break;
      check(seen_ops[index].op.kind == exp_ops[index].kind, $sformatf(
            "side effect %0d is %s, expected %s",
            index,
            seen_ops[index].op.kind.name(),
            exp_ops[index].kind.name()
            ));
      check(seen_ops[index].op.rule_id == exp_ops[index].rule_id, $sformatf(
            "side effect %0d for rule %0d, expected %0d",
            index,
            seen_ops[index].op.rule_id,
            exp_ops[index].rule_id
            ));
      if (exp_ops[index].check_timeout) begin
        check(seen_ops[index].op.timeout == exp_ops[index].timeout, "side effect timeout");
      end
      if (exp_ops[index].before_grant) begin
        check(grants == 1 && seen_ops[index].done < grant_cycle, $sformatf(
              "%s completed before the commit slot", exp_ops[index].kind.name()));
      end else begin
        check(grants == 1 && seen_ops[index].first > grant_cycle, $sformatf(
              "%s issued after the commit slot", exp_ops[index].kind.name()));
      end
    end
    cmd_active = 1'b0;
  endfunction

  // ===========================================================================
  // Monitor, responder and key driver
  // ===========================================================================
  typedef struct packed {
    logic          keyed;
    logic [1:0]    tag;
    inv_tcam_hit_t result;
  } ring_t;

  ring_t       ring         [RING];
  bit          op_open;
  seen_op_t    op_now;
  int unsigned op_wait;
  int unsigned op_delay_max;
  int unsigned keys_checked;
  int unsigned keys_hit;
  int unsigned keys_multi;

  always @(posedge clk) begin
    ring_t       expect_now;
    logic  [1:0] tag;
    bits_t       value;
    bit          drive_key;

    if (!rst_n) begin
      rule_op_done <= 1'b0;
      op_open = 1'b0;
      foreach (ring[index]) ring[index] = '0;
      model.clear();
      drive_key = reset_ending;
    end else begin
      // result of the key that entered TCAM_LAT cycles ago
      expect_now = ring[cyc%RING];
      if (hit == expect_now.result) begin
        checks++;
      end else begin
        check(1'b0, $sformatf(
              "hit=%0b slot=%0d rule=%0d prio=%0d, model hit=%0b slot=%0d rule=%0d prio=%0d",
              hit.hit,
              hit.slot,
              hit.rule_id,
              hit.prio,
              expect_now.result.hit,
              expect_now.result.slot,
              expect_now.result.rule_id,
              expect_now.result.prio
              ));
      end
      if (expect_now.keyed) begin
        keys_checked++;
        if (expect_now.result.hit) keys_hit++;
        if (expect_now.tag != 0) track_observe(32'(expect_now.tag) - 1, hit);
      end

      // a granted slot commits the held command
      if (slot_gnt) begin
        check(cmd_active, "slot granted without a command");
        check(slot_act == exp_act, "slot_act_o at the grant");
        if (exp_act) check(slot_rule == exp_slot_rule, "slot_rule_o at the grant");
        check(slot_drain == exp_drain, "slot_drain_o at the grant");
        grants++;
        grant_cycle = cyc;
        model.commit(cmd);
      end

      // the key of this cycle sees every slot granted before it
      ring[(cyc+TCAM_LAT)%RING] = '0;
      if (key_valid) begin
        ring[(cyc+TCAM_LAT)%RING].keyed  = 1'b1;
        ring[(cyc+TCAM_LAT)%RING].tag    = tag_now;
        ring[(cyc+TCAM_LAT)%RING].result = model.lookup(key);
        if (model.match_count(key) > 1) keys_multi++;
      end

      // stats and age responder
      if (rule_op_done) begin
        check(rule_op_valid && op_open, "side-effect completion without a request");
        op_now.done = cyc;
        seen_ops.push_back(op_now);
        op_open = 1'b0;
        rule_op_done <= 1'b0;
      end else if (rule_op_valid) begin
        if (!op_open) begin
          op_open      = 1'b1;
          op_now.op    = rule_op;
          op_now.first = cyc;
          op_wait      = $urandom_range(op_delay_max);
        end
        check(rule_op == op_now.op, "rule_op_o held while requested");
        if (op_wait == 0) begin
          rule_op_done <= 1'b1;
        end else begin
          op_wait--;
        end
      end

      if (cmd_done) begin
        check(cmd_active, "completion without a command");
        finish_command();
      end
      drive_key = 1'b1;
    end

    // next key, also in the first cycle after reset
    if (drive_key && key_in_cycle(cyc + 1)) begin
      value = next_key(cyc + 1, tag);
      key_valid <= 1'b1;
      key       <= value;
      tag_now = tag;
    end else begin
      key_valid <= 1'b0;
      key       <= tcam_random::bits();
      tag_now = '0;
    end

    cyc++;
    if (cyc > max_cycles) begin
      $display("TEST FAILED watchdog at cycle %0d", cyc);
      $fatal(1);
    end
  end

  // ===========================================================================
  // Command server
  // ===========================================================================
  inv_cmd_t    req_cmd;
  bit          req_now;
  bit          req_pending;
  bit          req_done;
  inv_status_e req_status;
  int unsigned req_cycles;
  int unsigned write_cycles[$];

  // every command goes through this one process, so it is built once
  initial begin : command_server
    longint unsigned start;
    longint unsigned waited;
    req_pending = 1'b0;
    req_done    = 1'b0;
    cmd_valid   = 1'b0;
    cmd         = '0;
    forever begin
      wait (req_pending);
      expect_command(req_cmd);
      if (req_now) begin
        cmd       = req_cmd;
        cmd_valid = 1'b1;
      end else begin
        @(posedge clk);
        cmd       <= req_cmd;
        cmd_valid <= 1'b1;
      end
      cmd_active = 1'b1;
      start      = cyc;
      waited     = 0;
      do begin
        @(posedge clk);
        waited++;
        if (waited > CMD_TIMEOUT) begin
          $display("TEST FAILED %s did not complete", req_cmd.opcode.name());
          $fatal(1);
        end
      end while (!cmd_done && rst_n);
      cmd_valid <= 1'b0;
      req_status = cmd_status;
      req_cycles = 32'(cyc - start);
      if (req_cmd.opcode == CMD_TCAM_WRITE && cmd_done && cmd_status == ST_OK) begin
        write_cycles.push_back(req_cycles);
      end
      // let the monitor close this command before the next one is set up
      @(negedge clk);
      req_pending = 1'b0;
      req_done    = 1'b1;
    end
  end

  task automatic issue(input inv_cmd_t command, output inv_status_e status, input bit now = 1'b0);
    req_cmd     = command;
    req_now     = now;
    req_done    = 1'b0;
    req_pending = 1'b1;
    wait (req_done);
    status = req_status;
  endtask

  task automatic run_expect(input inv_cmd_t command, input inv_status_e expected);
    inv_status_e status;
    check(model.expected_status(command) == expected, $sformatf(
          "test setup: %s expected %s", command.opcode.name(), expected.name()));
    issue(command, status);
  endtask

  function automatic inv_cmd_t make_cmd(input inv_opcode_e opcode, input int unsigned slot);
    inv_cmd_t command;
    command         = '0;
    command.opcode  = opcode;
    command.tag     = TAG_W'($urandom);
    command.slot    = TSLOT_W'(slot);
    command.timeout = TIMEOUT_W'($urandom);
    command.prio    = tcam_random::prio();
    command.action  = inv_action_t'(tcam_random::bits());
    return command;
  endfunction

  function automatic inv_cmd_t make_write(input int unsigned slot, input bits_t value,
                                          input bits_t mask, input logic [PRIO_W-1:0] prio,
                                          input int unsigned rule_id);
    inv_cmd_t command;
    command         = make_cmd(CMD_TCAM_WRITE, slot);
    command.key     = value;
    command.mask    = mask;
    command.prio    = prio;
    command.rule_id = RULE_ID_W'(rule_id);
    return command;
  endfunction

  function automatic inv_cmd_t random_write();
    return make_write(
        model.free_slot(),
        tcam_random::bits(),
        tcam_random::mask(),
        tcam_random::prio(),
        $urandom_range(
            RULE_IDS - 1)
    );
  endfunction

  task automatic write_rule(input int unsigned slot, input bits_t value, input bits_t mask,
                            input logic [PRIO_W-1:0] prio, input int unsigned rule_id);
    run_expect(make_write(slot, value, mask, prio, rule_id), ST_OK);
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // ===========================================================================
  // random_ops: random commands under changing traffic
  // ===========================================================================
  bit traffic_run;

  task automatic traffic_changer();
    int unsigned pick;
    while (traffic_run) begin
      pick = $urandom_range(99);
      if (pick < 45) begin
        traffic = TRAFFIC_TWO_OF_THREE;
      end else if (pick < 70) begin
        traffic     = TRAFFIC_RANDOM;
        traffic_pct = $urandom_range(90, 20);
      end else if (pick < 82) begin
        traffic = TRAFFIC_EVERY;
      end else begin
        traffic = TRAFFIC_NONE;
      end
      wait_cycles((traffic == TRAFFIC_EVERY) ? $urandom_range(150, 10) : $urandom_range(400, 20));
    end
  endtask

  function automatic inv_cmd_t random_command();
    inv_cmd_t command;
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 40 || model.valid_list.size() == 0) begin
      command = random_write();
      if ($urandom_range(1) == 0 && !model.valid[model.hot_slot()]) begin
        command.slot = TSLOT_W'(model.hot_slot());
      end
    end else if (pick < 52) begin
      command = random_write();
      command.retire_en = 1'b1;
      command.retire_slot = TSLOT_W'(model.valid_slot());
    end else if (pick < 57) begin
      command = random_write();
      command.slot = TSLOT_W'(model.valid_slot());
    end else if (pick < 72) begin
      command = make_cmd(CMD_TCAM_MODIFY,
                         ($urandom_range(4) == 0) ? model.hot_slot() : model.valid_slot());
    end else if (pick < 87) begin
      command = make_cmd(CMD_TCAM_DELETE,
                         ($urandom_range(4) == 0) ? model.hot_slot() : model.valid_slot());
    end else if (pick < 89) begin
      command = random_write();
      command.retire_en = 1'b1;
      command.retire_slot = TSLOT_W'(model.free_slot());
    end else if (pick < 92) begin
      // a missing slot
      command = make_cmd(($urandom_range(1) == 0) ? CMD_TCAM_MODIFY : CMD_TCAM_DELETE,
                         model.free_slot());
    end else begin
      command = random_write();
      case ($urandom_range(
          3
      ))
        0: command.rule_id = RULE_ID_W'($urandom_range((1 << RULE_ID_W) - 1, RULE_IDS));
        1: begin
          command.retire_en   = 1'b1;
          command.retire_slot = command.slot;
        end
        2: begin
          command.retire_en   = 1'b1;
          command.retire_slot = TSLOT_W'($urandom_range((1 << TSLOT_W) - 1, ENTRIES));
        end
        default: command.slot = TSLOT_W'($urandom_range((1 << TSLOT_W) - 1, ENTRIES));
      endcase
    end
    return command;
  endfunction

  task automatic test_random_ops(input int unsigned ops);
    inv_status_e status;
    int unsigned counts [inv_status_e];
    int unsigned issued;
    traffic_run = 1'b1;
    key_source  = KEYS_MIXED;
    fork
      traffic_changer();
    join_none
    // Past ops, commands go on, up to four times as many, until every status
    // has come, because only 8 commands in 100 have a bad argument.
    issued = 0;
    while (issued < ops || (ops >= 40 && issued < 4 * ops && !(counts[ST_BUSY] > 0
           && counts[ST_NOT_FOUND] > 0 && counts[ST_BAD_ARG] > 0))) begin
      issue(random_command(), status);
      counts[status]++;
      issued++;
      wait_cycles($urandom_range(30));
    end
    traffic_run = 1'b0;
    traffic     = TRAFFIC_TWO_OF_THREE;
    wait_cycles(400);
    check(keys_hit > keys_checked / 20, $sformatf("%0d of %0d keys hit", keys_hit, keys_checked));
    check(keys_multi > 0, "some keys match several rules");
    if (ops >= 40) begin
      check(
          counts[ST_OK] > ops / 2 && counts[ST_BUSY] > 0 && counts[ST_NOT_FOUND] > 0
            && counts[ST_BAD_ARG] > 0,
          "every status seen");
    end
    $display(
        "random_ops: %0d commands (%0d ok, %0d busy, %0d not found, %0d bad), %0d keys, %0d hits, %0d multiple matches, %0d rules left",
        issued, counts[ST_OK], counts[ST_BUSY], counts[ST_NOT_FOUND], counts[ST_BAD_ARG],
        keys_checked, keys_hit, keys_multi, model.valid_list.size());
  endtask

  // ===========================================================================
  // write_busy: a write into a valid slot changes nothing
  // ===========================================================================
  task automatic test_write_busy();
    bits_t value;
    bits_t mask;
    int unsigned slot;
    int unsigned other;
    inv_tcam_hit_t result;
    inv_cmd_t command;

    traffic = TRAFFIC_TWO_OF_THREE;
    for (int round = 0; round < 4; round++) begin
      key_source = KEYS_MIXED;
      slot = (round == 0) ? 0 : (round == 1) ? ENTRIES - 1 : model.hot_slot();
      other = (slot + 1) % ENTRIES;
      value = tcam_random::bits();
      mask = tcam_random::mask() | (bits_t'(16'hFFFF) << 64);
      if (model.valid[slot]) run_expect(make_cmd(CMD_TCAM_DELETE, slot), ST_OK);
      write_rule(slot, value, mask, 16'hFFFF, 100 + round);
      if (!model.valid[other]) begin
        write_rule(other, tcam_random::bits(), tcam_random::mask(), tcam_random::prio(), 200);
      end

      // a flow on the rule in the slot
      flow_key[0] = tcam_random::key_for(value, mask);
      flow_count  = 1;
      flow_next   = 0;
      key_source  = KEYS_FLOWS;
      wait_cycles(TCAM_LAT + 2);
      result = model.lookup(flow_key[0]);
      check(result.hit && 32'(result.slot) == slot, "busy test flow hits its rule");
      track_set(0, result, result);

      // a plain write and one that would retire the neighbour
      run_expect(make_write(slot, tcam_random::bits(), tcam_random::mask(), 16'hFFFF, 300),
                 ST_BUSY);
      command             = make_write(slot, tcam_random::bits(), '0, 16'hFFFF, 301);
      command.retire_en   = 1'b1;
      command.retire_slot = TSLOT_W'(other);
      run_expect(command, ST_BUSY);
      check(model.valid[other], "neighbour still valid");
      wait_cycles(60);
      check(track_seen_old[0] + track_seen_new[0] > 20, "flow unchanged through the busy writes");

      // the neighbour was not retired
      flow_key[0] = model.hit_key(other);
      result      = model.lookup(flow_key[0]);
      wait_cycles(TCAM_LAT + 2);
      track_set(0, result, result);
      wait_cycles(30);
      check(result.hit && track_seen_old[0] + track_seen_new[0] > 10, "neighbour still hits");
      track_on[0] = 1'b0;
    end
  endtask

  // ===========================================================================
  // errors: argument errors and missing slots change nothing
  // ===========================================================================
  task automatic test_errors();
    inv_cmd_t command;
    int unsigned slot;

    traffic     = TRAFFIC_RANDOM;
    traffic_pct = 50;
    key_source  = KEYS_MIXED;
    for (int index = 0; index < 4; index++) run_expect(random_write(), ST_OK);
    slot = model.valid_list[0];

    if (ENTRIES < (1 << TSLOT_W)) begin
      run_expect(make_write(ENTRIES, tcam_random::bits(), '0, 1, 1), ST_BAD_ARG);
      run_expect(make_cmd(CMD_TCAM_MODIFY, ENTRIES), ST_BAD_ARG);
      run_expect(make_cmd(CMD_TCAM_DELETE, (1 << TSLOT_W) - 1), ST_BAD_ARG);
      command             = make_write(model.free_slot(), tcam_random::bits(), '0, 1, 1);
      command.retire_en   = 1'b1;
      command.retire_slot = TSLOT_W'(ENTRIES);
      run_expect(command, ST_BAD_ARG);
    end
    run_expect(make_write(model.free_slot(), tcam_random::bits(), '0, 1, RULE_IDS), ST_BAD_ARG);
    run_expect(make_write(model.free_slot(), tcam_random::bits(), '0, 1, (1 << RULE_ID_W) - 1),
               ST_BAD_ARG);
    command             = make_write(model.free_slot(), tcam_random::bits(), '0, 1, 1);
    command.retire_en   = 1'b1;
    command.retire_slot = command.slot;
    run_expect(command, ST_BAD_ARG);

    // a bad rule ID is reported ahead of a busy slot
    run_expect(make_write(slot, tcam_random::bits(), '0, 1, RULE_IDS), ST_BAD_ARG);

    // opcodes of other units
    run_expect(make_cmd(CMD_EXACT_INSERT, slot), ST_BAD_ARG);
    run_expect(make_cmd(CMD_NOP, slot), ST_BAD_ARG);

    // missing slots
    run_expect(make_cmd(CMD_TCAM_MODIFY, model.free_slot()), ST_NOT_FOUND);
    run_expect(make_cmd(CMD_TCAM_DELETE, model.free_slot()), ST_NOT_FOUND);
    slot = model.valid_list[0];

    // a slot deleted twice
    run_expect(make_cmd(CMD_TCAM_DELETE, slot), ST_OK);
    run_expect(make_cmd(CMD_TCAM_DELETE, slot), ST_NOT_FOUND);
    run_expect(make_cmd(CMD_TCAM_MODIFY, slot), ST_NOT_FOUND);
    wait_cycles(200);
  endtask

  // ===========================================================================
  // retire_invalid: a write whose retire slot is invalid
  // ===========================================================================
  // The retire has no effect and the write completes OK after drain. The old
  // slot's rule ID is stale and is handed to a live rule first, so a disarm
  // of that ID would show up as an extra side effect.
  task automatic test_retire_invalid();
    inv_cmd_t command;
    int unsigned old_slot;
    int unsigned new_slot;
    int unsigned live_slot;
    int unsigned rule_id;
    bits_t value;
    bits_t mask;
    inv_tcam_hit_t result;

    for (int round = 0; round < 4; round++) begin
      traffic     = (round % 2 == 0) ? TRAFFIC_TWO_OF_THREE : TRAFFIC_RANDOM;
      traffic_pct = 70;
      key_source  = KEYS_MIXED;
      rule_id    = 10 + round;

      // a slot written and deleted, its rule ID then reused elsewhere
      old_slot   = (round == 0) ? 0 : (round == 1) ? ENTRIES - 1 : model.free_slot();
      if (model.valid[old_slot]) run_expect(make_cmd(CMD_TCAM_DELETE, old_slot), ST_OK);
      write_rule(old_slot, tcam_random::bits(), tcam_random::mask(), tcam_random::prio(),
                 rule_id);
      run_expect(make_cmd(CMD_TCAM_DELETE, old_slot), ST_OK);
      live_slot = model.free_slot();
      if (live_slot == old_slot) live_slot = (old_slot + 1) % ENTRIES;
      if (model.valid[live_slot]) run_expect(make_cmd(CMD_TCAM_DELETE, live_slot), ST_OK);
      write_rule(live_slot, tcam_random::bits(), tcam_random::mask(), tcam_random::prio(),
                 rule_id);

      // the write with the retire of the invalid slot, under a flow on it
      do begin
        new_slot = model.free_slot();
      end while (new_slot == old_slot);
      value               = tcam_random::bits();
      mask                = tcam_random::mask() | (bits_t'(16'hFFFF) << 96);
      command             = make_write(new_slot, value, mask, 16'hFFFF, 400 + round);
      command.retire_en   = 1'b1;
      command.retire_slot = TSLOT_W'(old_slot);
      flow_key[0]         = tcam_random::key_for(value, mask);
      flow_count          = 1;
      flow_next           = 0;
      key_source          = KEYS_FLOWS;
      result              = '{hit: 1'b1, slot: TSLOT_W'(new_slot), rule_id: RULE_ID_W'(400 + round),
                              prio: 16'hFFFF};
      wait_cycles(TCAM_LAT + 2);
      track_set(0, model.lookup(flow_key[0]), result);
      run_expect(command, ST_OK);
      check(model.valid[new_slot] && !model.valid[old_slot] && model.valid[live_slot],
            "write made valid, retire slot still invalid, live slot kept");
      wait_cycles(40);
      check(track_seen_new[0] > 10, "flow hits the written rule");
      track_on[0] = 1'b0;
      key_source  = KEYS_MIXED;
    end
  endtask

  // ===========================================================================
  // update_time: column rewrites at full load
  // ===========================================================================
  task automatic test_update_time();
    int unsigned worst[2];
    int unsigned slot;
    inv_status_e status;
    inv_cmd_t command;

    op_delay_max = 24;
    traffic      = TRAFFIC_TWO_OF_THREE;
    worst        = '{0, 0};

    // a constant key on a live rule keeps selecting the same halves
    slot         = model.hot_slot();
    write_rule(slot, tcam_random::bits(), tcam_random::mask(), tcam_random::prio(), 7);
    constant_key = model.hit_key(slot);
    for (int round = 0; round < 10; round++) begin
      key_source = (round < 5) ? KEYS_CONSTANT : KEYS_MIXED;
      if (round == 3) constant_key = tcam_random::bits();
      command = random_write();
      if (round == 4 || round == 9) begin
        command.retire_en   = 1'b1;
        command.retire_slot = TSLOT_W'(model.valid_list[0]);
      end
      check(model.expected_status(command) == ST_OK, "update_time setup");
      issue(command, status);
      check(status == ST_OK && req_cycles <= UPDATE_BOUND, $sformatf(
            "write took %0d cycles", req_cycles));
      if (req_cycles > worst[round/5]) worst[round/5] = req_cycles;
    end
    wait_cycles(100);
    $display(
        "update_time: TCAM_WRITE at two keys in three cycles took at most %0d cycles with a constant key and %0d with random keys (bound %0d, side effects answered within %0d cycles)",
        worst[0], worst[1], UPDATE_BOUND, op_delay_max);
  endtask

  // ===========================================================================
  // update_worst: column rewrites under key patterns aimed at the walkers
  // ===========================================================================
  // Each pattern gives the half of every slice for the two keys of each
  // three-cycle window. A half needs a free cycle to read a row and another
  // to write it back, and the row buffer shared by the two halves bridges a
  // busy cycle between them. A half that sees keys in both key cycles keeps
  // only the idle cycle, so its walker has to use the buffer on every row.
  // The last pattern is the slowest of up to six windows that selects both
  // halves equally often.
  typedef struct {
    string name;
    string halves;
  } half_pattern_t;

  task automatic test_update_worst();
    half_pattern_t patterns  [$];
    int unsigned   worst_all;
    int unsigned   worst;
    inv_status_e   status;
    inv_cmd_t      command;

    patterns.push_back('{"half 0 starved", "00"});
    patterns.push_back('{"half 1 starved", "11"});
    patterns.push_back('{"halves crossed", "01"});
    patterns.push_back('{"halves crossed, swapped", "10"});
    patterns.push_back('{"starved half alternating", "0011"});
    patterns.push_back('{"both halves, balanced worst", "000001110111"});

    op_delay_max = 24;
    traffic      = TRAFFIC_TWO_OF_THREE;
    worst_all    = 0;
    foreach (patterns[index]) begin
      half_pattern.delete();
      for (int position = 0; position < patterns[index].halves.len(); position++) begin
        half_pattern.push_back(patterns[index].halves.getc(position) == "1");
      end
      key_source = KEYS_HALVES;
      worst      = 0;

      // writes start at varied phases of the pattern
      for (int round = 0; round < 6; round++) begin
        wait_cycles(1 + (round * 5) % 13);
        if (model.valid_list.size() > ENTRIES / 2) begin
          run_expect(make_cmd(CMD_TCAM_DELETE, model.valid_list[0]), ST_OK);
        end
        command = random_write();
        check(model.expected_status(command) == ST_OK, "update_worst setup");
        issue(command, status);
        check(status == ST_OK && req_cycles <= UPDATE_BOUND, $sformatf(
              "%s: write took %0d cycles, bound %0d", patterns[index].name, req_cycles, UPDATE_BOUND
              ));
        if (req_cycles > worst) worst = req_cycles;
      end
      if (worst > worst_all) worst_all = worst;
      $display("update_worst: %s (%s): at most %0d cycles", patterns[index].name,
               patterns[index].halves, worst);
    end
    key_source = KEYS_MIXED;
    wait_cycles(100);
    $display(
        "update_worst: TCAM_WRITE at two keys in three cycles took at most %0d cycles over all patterns, %0d-bit slices (bound %0d, side effects answered within %0d cycles)",
        worst_all, TCAM_SLICE_BITS, UPDATE_BOUND, op_delay_max);
  endtask

  // ===========================================================================
  // atomic_update: write with retire, modify and delete under a hitting flow
  // ===========================================================================
  task automatic test_atomic_update();
    int unsigned old_slots[4];
    int unsigned new_slots[4];
    logic [PRIO_W-1:0] old_prios[4];
    logic [PRIO_W-1:0] new_prios[4];
    inv_key_t old_value;
    inv_key_t old_mask;
    inv_key_t new_value;
    inv_key_t new_mask;
    inv_key_t flow;
    inv_key_t old_only;
    inv_key_t unrelated_mask;
    inv_tcam_hit_t old_hit;
    inv_tcam_hit_t new_hit;
    inv_cmd_t command;
    int unsigned old_slot;
    int unsigned new_slot;

    op_delay_max = 12;
    traffic      = TRAFFIC_TWO_OF_THREE;
    key_source   = KEYS_MIXED;

    // unrelated rules, none of them a catch-all for the flows
    for (int index = 0; index < 6; index++) begin
      command                = random_write();
      unrelated_mask         = inv_key_t'(command.mask);
      unrelated_mask.eth_src = '1;
      command.mask           = unrelated_mask;
      run_expect(command, ST_OK);
    end

    old_slots = '{1, ENTRIES - 1, ENTRIES / 2, model.free_slot()};
    new_slots = '{ENTRIES - 1, 0, ENTRIES / 2 + 1, 0};
    new_slots[3] = (old_slots[3] + 1 + $urandom_range(ENTRIES - 2)) % ENTRIES;
    old_prios = '{16'd10, 16'd20, 16'd5, tcam_random::prio()};
    new_prios = '{16'd20, 16'd10, 16'd5, tcam_random::prio()};

    for (int round = 0; round < 4; round++) begin
      old_slot = old_slots[round];
      new_slot = new_slots[round];
      check(old_slot != new_slot, "atomic setup slots differ");

      // old rule on an IPv4 destination /24, new rule adds the L4 port
      old_value        = inv_key_t'(tcam_random::bits());
      old_value.ip_dst = {IPV4_MAPPED, 32'($urandom)};
      old_mask         = '0;
      old_mask.ip_dst  = {{IPV4_PREFIX_BASE + 24{1'b1}}, 8'h00};
      new_value        = inv_key_t'(tcam_random::bits());
      new_value.ip_dst = old_value.ip_dst;
      new_mask         = old_mask;
      new_mask.l4_dst  = 16'hFFFF;
      flow             = inv_key_t'(tcam_random::bits());
      flow.ip_dst      = old_value.ip_dst;
      flow.l4_dst      = new_value.l4_dst;
      old_only         = flow;
      old_only.l4_dst  = new_value.l4_dst ^ 16'h0100;

      key_source       = KEYS_MIXED;
      if (model.valid[old_slot]) run_expect(make_cmd(CMD_TCAM_DELETE, old_slot), ST_OK);
      if (model.valid[new_slot]) run_expect(make_cmd(CMD_TCAM_DELETE, new_slot), ST_OK);
      write_rule(old_slot, old_value, old_mask, old_prios[round], 1000 + old_slot);

      flow_key[0] = flow;
      flow_key[1] = old_only;
      flow_count  = 2;
      flow_next   = 0;
      key_source  = KEYS_FLOWS;
      wait_cycles(TCAM_LAT + 2);
      check(model.match_count(flow) == 1 && model.match_count(old_only) == 1,
            "atomic setup matches");

      old_hit = model.lookup(flow);
      new_hit = '{
          hit: 1'b1,
          slot: TSLOT_W'(new_slot),
          rule_id: RULE_ID_W'(2000 + new_slot),
          prio: new_prios[round]
      };
      track_set(0, old_hit, new_hit);
      track_set(1, old_hit, '0);

      // keys on every cycle hold back the selected halves, then two in three
      traffic = TRAFFIC_EVERY;
      fork
        begin
          wait_cycles(150);
          traffic = TRAFFIC_TWO_OF_THREE;
        end
      join_none
      command = make_write(new_slot, new_value, new_mask, new_prios[round], 2000 + new_slot);
      command.retire_en = 1'b1;
      command.retire_slot = TSLOT_W'(old_slot);
      run_expect(command, ST_OK);
      wait_cycles(120);
      check(track_seen_old[0] > 20 && track_seen_new[0] > 20, $sformatf(
            "flow saw %0d old and %0d new results", track_seen_old[0], track_seen_new[0]));
      check(track_seen_old[1] > 20 && track_seen_new[1] > 20, $sformatf(
            "old-only key saw %0d hits and %0d misses", track_seen_old[1], track_seen_new[1]));

      // priority change of the new rule
      command      = make_cmd(CMD_TCAM_MODIFY, new_slot);
      command.prio = new_prios[round] ^ 16'h0101;
      old_hit      = new_hit;
      new_hit.prio = command.prio;
      track_set(0, old_hit, new_hit);
      track_set(1, '0, '0);
      run_expect(command, ST_OK);
      wait_cycles(40);
      check(track_seen_old[0] > 0 && track_seen_new[0] > 5, "flow saw the modify");

      // delete of the new rule
      track_set(0, new_hit, '0);
      run_expect(make_cmd(CMD_TCAM_DELETE, new_slot), ST_OK);
      wait_cycles(40);
      check(track_seen_old[0] > 0 && track_seen_new[0] > 5, "flow saw the delete");
      track_on[0] = 1'b0;
      track_on[1] = 1'b0;
    end
  endtask

  // ===========================================================================
  // tie_order: equal priorities resolve to the lower slot
  // ===========================================================================
  typedef enum int {
    TIE_WRITE,
    TIE_DELETE,
    TIE_MODIFY
  } tie_step_e;

  // each step changes one slot, then the flow must hit the expected winner
  task automatic tie_step(input tie_step_e step, input int unsigned slot,
                          input logic [PRIO_W-1:0] prio, input int unsigned winner);
    inv_cmd_t command;
    inv_tcam_hit_t result;
    case (step)
      TIE_WRITE: begin
        command = make_write(
            slot,
            flow_key[0],
            tcam_random::mask() & tcam_random::mask() & tcam_random::mask(),
            prio,
            500 + slot
        );
      end
      TIE_DELETE: command = make_cmd(CMD_TCAM_DELETE, slot);
      default: begin
        command      = make_cmd(CMD_TCAM_MODIFY, slot);
        command.prio = prio;
      end
    endcase
    run_expect(command, ST_OK);
    wait_cycles(TCAM_LAT + 2);
    result = '{
        hit: 1'b1,
        slot: TSLOT_W'(winner),
        rule_id: model.rule[winner],
        prio: model.prio[winner]
    };
    track_set(0, result, result);
    wait_cycles(30);
    check(track_seen_new[0] > 10, $sformatf("tie winner slot %0d seen", winner));
    track_on[0] = 1'b0;
  endtask

  task automatic test_tie_order();
    int unsigned order  [11];
    int unsigned slots  [ $];
    int unsigned lowest;
    int unsigned slot;

    traffic = TRAFFIC_TWO_OF_THREE;
    flow_key[0] = tcam_random::bits();
    flow_count = 1;
    flow_next = 0;
    key_source = KEYS_FLOWS;

    // slots across tree stage borders, written from high to low
    order = '{ENTRIES - 1, ENTRIES / 2 + 1, ENTRIES / 2, ENTRIES / 2 - 1, 33, 32, 17, 16, 5, 4, 3};
    foreach (order[index]) begin
      if (slots.size() == 0 || order[index] < slots[$]) slots.push_back(order[index]);
    end
    foreach (slots[index]) tie_step(TIE_WRITE, slots[index], 16'd40, slots[index]);
    tie_step(TIE_WRITE, 0, 16'd40, 0);
    tie_step(TIE_WRITE, 1, 16'd39, 0);

    // removing the winner passes the tie to the next lower slot
    tie_step(TIE_DELETE, 0, 16'd0, 3);
    tie_step(TIE_DELETE, 3, 16'd0, 4);

    // a higher priority wins from any slot, an equal one ties again
    tie_step(TIE_MODIFY, ENTRIES - 1, 16'd41, ENTRIES - 1);
    tie_step(TIE_MODIFY, 17, 16'd41, 17);
    tie_step(TIE_MODIFY, 1, 16'd41, 1);

    // random sets of equal-priority rules
    for (int round = 0; round < 6; round++) begin
      while (model.valid_list.size() > 0) begin
        run_expect(make_cmd(CMD_TCAM_DELETE, model.valid_list[0]), ST_OK);
      end
      lowest = ENTRIES;
      for (int index = 0; index < 5; index++) begin
        slot = model.free_slot();
        if (slot < lowest) lowest = slot;
        tie_step(TIE_WRITE, slot, 16'd7, (index == 0) ? slot : lowest);
      end
    end
    track_on[0] = 1'b0;
  endtask

  // ===========================================================================
  // wide_masks: rules on the whole key, on its edge slices and on addresses
  // ===========================================================================
  localparam int unsigned SLICE_TOP = KEY_W - TCAM_SLICE_BITS;
  localparam int MISS = -1;

  // Up to three flows at a time, each one checked on every key against the
  // model. The setup check makes sure the model gives the slot the flow was
  // made for, so a step cannot pass on a result nobody meant.
  task automatic wide_flows(input string name, input int unsigned count, input bits_t keys[3],
                            input int slots[3]);
    inv_tcam_hit_t result;
    foreach (track_on[flow]) track_on[flow] = 1'b0;
    for (int unsigned flow = 0; flow < count; flow++) flow_key[flow] = keys[flow];
    flow_count = count;
    flow_next  = 0;
    key_source = KEYS_FLOWS;
    wait_cycles(TCAM_LAT + 2);

    for (int unsigned flow = 0; flow < count; flow++) begin
      result = model.lookup(keys[flow]);
      check((slots[flow] == MISS) ? !result.hit : (result.hit && 32'(result.slot) == slots[flow]),
            $sformatf(
            "%s, flow %0d: model gives hit=%0b slot=%0d, test meant slot %0d",
            name,
            flow,
            result.hit,
            result.slot,
            slots[flow]
            ));
      track_set(flow, result, result);
    end
    wait_cycles(15 * count);

    for (int unsigned flow = 0; flow < count; flow++) begin
      check(track_seen_new[flow] >= 5, $sformatf(
            "%s, flow %0d: %0d keys gave the expected result", name, flow, track_seen_new[flow]));
    end
    foreach (track_on[flow]) track_on[flow] = 1'b0;
    key_source = KEYS_MIXED;
  endtask

  function automatic bits_t flip(input bits_t value, input int unsigned position);
    bits_t result;
    result           = value;
    result[position] = ~result[position];
    return result;
  endfunction

  task automatic test_wide_masks();
    int unsigned full_slot;
    int unsigned full_other_slot;
    int unsigned top_slot;
    int unsigned bottom_slot;
    int unsigned all_slot;
    int unsigned low_edge;
    int unsigned high_edge;
    int unsigned middle;
    bits_t       full_value;
    bits_t       top_value;
    bits_t       bottom_value;
    bits_t       top_mask;
    bits_t       bottom_mask;
    bits_t       top_key;
    bits_t       bottom_key;
    bits_t       both_key;
    inv_key_t    v4_value;
    inv_key_t    v4_mask;
    inv_key_t    v6_value;
    inv_key_t    v6_mask;
    inv_key_t    v4_key;
    inv_key_t    v6_key;
    inv_key_t    v4_other;
    inv_key_t    v6_other;
    bits_t       noise;
    inv_cmd_t    command;

    traffic = TRAFFIC_TWO_OF_THREE;
    key_source = KEYS_MIXED;
    op_delay_max = 12;

    for (int round = 0; round < 3; round++) begin
      while (model.valid_list.size() > 0) begin
        run_expect(make_cmd(CMD_TCAM_DELETE, model.valid_list[0]), ST_OK);
      end

      // slots at the table edges and the tree halves, moved every round
      full_slot = (round == 0) ? ENTRIES - 1 : model.free_slot();
      full_other_slot = (round == 0) ? ENTRIES / 2 : (full_slot + 1) % ENTRIES;
      top_slot = (round == 0) ? 1 : (full_slot + 2) % ENTRIES;
      bottom_slot = (round == 0) ? ENTRIES / 2 - 1 : (full_slot + 3) % ENTRIES;
      all_slot = (round == 0) ? 0 : (full_slot + 4) % ENTRIES;
      low_edge = (top_slot < bottom_slot) ? top_slot : bottom_slot;
      high_edge = (top_slot < bottom_slot) ? bottom_slot : top_slot;

      // edge slice rules, and a full-key value unlike both edge slices
      top_mask = '0;
      top_mask[SLICE_TOP+:TCAM_SLICE_BITS] = '1;
      bottom_mask = '0;
      bottom_mask[0+:TCAM_SLICE_BITS] = '1;
      top_value = tcam_random::bits();
      bottom_value = tcam_random::bits();
      full_value = tcam_random::bits();
      full_value[SLICE_TOP+:TCAM_SLICE_BITS] = ~top_value[SLICE_TOP+:TCAM_SLICE_BITS];
      full_value[0+:TCAM_SLICE_BITS] = ~bottom_value[0+:TCAM_SLICE_BITS];

      write_rule(full_slot, full_value, '1, 16'd50, 600 + round);
      write_rule(full_other_slot, flip(full_value, KEY_W - 1), '1, 16'd50, 610 + round);
      write_rule(top_slot, top_value, top_mask, 16'd20, 620 + round);
      write_rule(bottom_slot, bottom_value, bottom_mask, 16'd20, 630 + round);

      // a mask of all 512 bits takes every bit, the edge bits included
      middle = $urandom_range(SLICE_TOP - 1, TCAM_SLICE_BITS);
      wide_flows("full mask", 3, '{full_value, flip(full_value, KEY_W - 1), flip(full_value, 0)},
                 '{full_slot, full_other_slot, MISS});
      wide_flows("full mask, inner bits", 3,
                 '{
                     flip(full_value, middle),
                     flip(full_value, TCAM_SLICE_BITS),
                     flip(full_value, SLICE_TOP - 1)
                 },
                 '{MISS, MISS, MISS});

      // a top or bottom slice mask cares for exactly its slice
      top_key                                = tcam_random::bits();
      top_key[SLICE_TOP+:TCAM_SLICE_BITS]    = top_value[SLICE_TOP+:TCAM_SLICE_BITS];
      top_key[0+:TCAM_SLICE_BITS]            = ~bottom_value[0+:TCAM_SLICE_BITS];
      bottom_key                             = tcam_random::bits();
      bottom_key[0+:TCAM_SLICE_BITS]         = bottom_value[0+:TCAM_SLICE_BITS];
      bottom_key[SLICE_TOP+:TCAM_SLICE_BITS] = ~top_value[SLICE_TOP+:TCAM_SLICE_BITS];
      wide_flows("top slice", 3, '{top_key, flip(top_key, SLICE_TOP), flip(top_key, SLICE_TOP - 1)},
                 '{top_slot, MISS, top_slot});
      wide_flows(
          "bottom slice", 3,
          '{bottom_key, flip(bottom_key, TCAM_SLICE_BITS - 1), flip(bottom_key, TCAM_SLICE_BITS)},
          '{bottom_slot, MISS, bottom_slot});

      // both edges at equal priority go to the lower slot, then to the higher priority
      both_key                     = top_key;
      both_key[0+:TCAM_SLICE_BITS] = bottom_value[0+:TCAM_SLICE_BITS];
      wide_flows("both edge slices, tie", 1, '{both_key, '0, '0}, '{low_edge, MISS, MISS});
      command      = make_cmd(CMD_TCAM_MODIFY, high_edge);
      command.prio = 16'd21;
      run_expect(command, ST_OK);
      wide_flows("both edge slices, higher priority", 1, '{both_key, '0, '0},
                 '{high_edge, MISS, MISS});

      // a full-key rule on that key beats both edges only once it outranks them
      write_rule(all_slot, both_key, '1, 16'd10, 640 + round);
      wide_flows("full mask under edge slices", 2, '{both_key, flip(both_key, middle), '0},
                 '{high_edge, high_edge, MISS});
      command      = make_cmd(CMD_TCAM_MODIFY, all_slot);
      command.prio = 16'd60;
      run_expect(command, ST_OK);
      wide_flows("full mask over edge slices", 2, '{both_key, flip(both_key, middle), '0},
                 '{all_slot, high_edge, MISS});
    end

    // An IPv4 /8 in mapped form and an IPv6 /8 with the same leading bits
    while (model.valid_list.size() > 0) begin
      run_expect(make_cmd(CMD_TCAM_DELETE, model.valid_list[0]), ST_OK);
    end
    v4_value        = '0;
    v4_value.ip_dst = {IPV4_MAPPED, 32'h2600_0000};
    v4_mask         = '0;
    v4_mask.ip_dst  = {{IPV4_PREFIX_BASE + 8{1'b1}}, 24'h0};
    v6_value        = '0;
    v6_value.ip_dst = {16'h2600, 112'h0};
    v6_mask         = '0;
    v6_mask.ip_dst  = {8'hFF, 120'h0};
    write_rule(2, v4_value, v4_mask, 16'd5, 700);
    write_rule(3, v6_value, v6_mask, 16'd5, 701);
    noise         = tcam_random::bits();
    v4_key        = inv_key_t'(tcam_random::bits());
    v4_key.ip_dst = {IPV4_MAPPED, 8'h26, noise[23:0]};
    v6_key        = inv_key_t'(tcam_random::bits());
    v6_key.ip_dst = {8'h26, noise[KEY_W-1-:120]};
    wide_flows("IPv4 and IPv6 of one leading byte", 2, '{v4_key, v6_key, '0}, '{2, 3, MISS});
    v4_other        = v4_key;
    v4_other.ip_dst = {IPV4_MAPPED, 8'h27, v4_key.ip_dst[23:0]};
    v6_other        = v6_key;
    v6_other.ip_dst = {8'h27, v6_key.ip_dst[119:0]};
    wide_flows("IPv4 and IPv6 of another leading byte", 2, '{v4_other, v6_other, '0},
               '{MISS, MISS, MISS});
  endtask

  // ===========================================================================
  // reset_mid: reset during a write under traffic
  // ===========================================================================
  task automatic test_reset_mid();
    inv_cmd_t command;
    inv_status_e status;
    bits_t value;
    bits_t mask;

    for (int round = 0; round < 3; round++) begin
      traffic    = TRAFFIC_TWO_OF_THREE;
      key_source = KEYS_MIXED;
      for (int index = 0; index < 3; index++) run_expect(random_write(), ST_OK);

      // a write in progress when reset arrives
      command = random_write();
      fork
        issue(command, status);
      join_none
      wait_cycles($urandom_range(150, 5 + round * 60));

      // keys on one flow from the first cycle after reset
      value       = tcam_random::bits();
      mask        = tcam_random::mask() | bits_t'(32'hFFFF_0000);
      flow_key[0] = tcam_random::key_for(value, mask);
      flow_count  = 1;
      flow_next   = 0;
      key_source  = KEYS_FLOWS;
      track_on[0] = 1'b0;
      rst_n       = 1'b0;
      cmd_active  = 1'b0;
      wait_cycles(2);
      reset_ending = 1'b1;
      @(posedge clk);
      #0.1 rst_n = 1'b1;
      reset_ending = 1'b0;
      check(!hit.hit && !cmd_done && !slot_req && !rule_op_valid, "outputs idle after reset");
      wait (req_done);

      // a rewrite of the same slot, issued in the first cycle after reset
      track_set(0, '0, '{hit: 1'b1, slot: command.slot, rule_id: 77, prio: 16'd3});
      issue(make_write(32'(command.slot), value, mask, 16'd3, 77), status, 1'b1);
      check(status == ST_OK, "write issued in the first cycle after reset");
      wait_cycles(40);
      check(ready, "ready after reset");
      check(track_seen_old[0] > 0 && track_seen_new[0] > 10,
            "flow missed before and hit after the rewrite");
      track_on[0] = 1'b0;
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    string test;
    int unsigned seed;
    int unsigned ops;

    if (!$value$plusargs("test=%s", test)) test = "random_ops";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", ops)) ops = 60;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    void'($urandom(seed));

    model        = new(ENTRIES, RULE_IDS);
    cyc          = 0;
    checks       = 0;
    errors       = 0;
    keys_checked = 0;
    keys_hit     = 0;
    keys_multi   = 0;
    cmd_active   = 1'b0;
    traffic      = TRAFFIC_NONE;
    traffic_pct  = 50;
    key_source   = KEYS_MIXED;
    constant_key = '0;
    flow_count   = 1;
    flow_next    = 0;
    op_delay_max = 6;
    tag_now      = '0;
    reset_ending = 1'b0;
    foreach (track_on[flow]) track_on[flow] = 1'b0;
    foreach (flow_key[flow]) flow_key[flow] = '0;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    check(ready, "ready after reset");

    case (test)
      "random_ops":    test_random_ops(ops);
      "write_busy":    test_write_busy();
      "errors":        test_errors();
      "update_time":   test_update_time();
      "update_worst":  test_update_worst();
      "atomic_update": test_atomic_update();
      "tie_order":     test_tie_order();
      "reset_mid":     test_reset_mid();
      "retire_invalid": test_retire_invalid();
      "wide_masks":    test_wide_masks();
      default: begin
        $display("TEST FAILED unknown test %s", test);
        $fatal(1);
      end
    endcase

    traffic = TRAFFIC_NONE;
    wait_cycles(TCAM_LAT + 4);
    check(keys_checked > 0, "keys were checked");
    check(!cmd_active && !slot_req && !rule_op_valid, "engine idle at the end");
    $display("%s: %0d keys checked, %0d hit, %0d cycles", test, keys_checked, keys_hit, cyc);
    inv_tb_pkg::report_verdict(checks, errors);
  end

endmodule
