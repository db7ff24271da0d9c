// =============================================================================
// tb_exact_path.sv : inv_exact_path testbench, keys, commands and slots
// =============================================================================

`timescale 1ns / 1ps

module tb_exact_path
  import inv_pkg::*;
  import exact_path_model_pkg::*;
#(
    parameter int unsigned NUM_BANKS       = NUM_BANKS_DEF,
    parameter int unsigned BANK_ENTRIES    = BANK_ENTRIES_DEF,
    parameter int unsigned TCAM_ENTRIES    = TCAM_ENTRIES_DEF,
    parameter int unsigned TCAM_SLICE_BITS = TCAM_SLICE_BITS_DEF
);

  localparam int unsigned RULE_IDS = rule_ids(NUM_BANKS, BANK_ENTRIES, TCAM_ENTRIES);
  localparam int unsigned ROWS = bank_rows(BANK_ENTRIES);
  localparam int unsigned ROW_BITS = $clog2(ROWS);
  localparam int unsigned RING = 16;
  localparam int unsigned HOT_ROWS = 4;
  localparam int unsigned GONE_KEEP = 64;
  localparam int unsigned PREFIX_CASES[6] = '{0, 1, 64, 96, 127, 128};

  // ===========================================================================
  // Clock, reset, DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  localparam time CLK_PERIOD = 10ns;

  always #(CLK_PERIOD / 2) clk = !clk;

  logic                          ready;
  logic                          key_valid;
  inv_key_t                      key;
  inv_bank_hit_t [NUM_BANKS-1:0] hit;
  logic                          cmd_valid;
  inv_cmd_t                      cmd;
  logic                          cmd_done;
  inv_status_e                   cmd_status;
  logic          [    CNT_W-1:0] cmd_data;
  logic                          slot_req;
  logic                          slot_gnt;
  logic                          slot_act;
  logic          [RULE_ID_W-1:0] slot_rule;
  logic                          slot_drain;
  logic                          rule_op_valid;
  inv_rule_op_t                  rule_op;
  logic                          rule_op_done;

  // slots only in keyless cycles, as inv_lookup grants them
  assign slot_gnt = slot_req && !key_valid;

  inv_exact_path #(
      .NUM_BANKS   (NUM_BANKS),
      .BANK_ENTRIES(BANK_ENTRIES),
      .RULE_IDS    (RULE_IDS)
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

  bind inv_exact_path relocation_check #(.NUM_BANKS(NUM_BANKS)) u_relocation_check (.clk_i(clk_i), .rst_ni(rst_ni), .key_valid_i(key_valid_i), .key_i(key_i), .hit_i(hit_o), .cmd_valid_i(cmd_valid_i), .cmd_i(cmd_i), .cmd_done_i(cmd_done_o), .cmd_status_i(cmd_status_o));
  bind inv_exact_path search_path_check #(.NUM_BANKS(NUM_BANKS), .BANK_ENTRIES(BANK_ENTRIES)) u_search_path_check (.clk_i(clk_i), .rst_ni(rst_ni), .write_a_i(acc_write_a), .write_b_i(acc_write_b), .row_a_i(acc_row_a), .row_b_i(acc_row_b), .wdata_i(acc_wdata), .seed_i(seed), .bank_i(u_cuckoo.u_seq.bank_q), .root_a_i(u_cuckoo.root_bucket_a), .root_b_i(u_cuckoo.root_bucket_b), .slot_req_i(u_cuckoo.u_seq.req_q), .slots_busy_i(u_cuckoo.slots_busy), .done_i(u_cuckoo.search_done), .found_i(u_cuckoo.search_found), .length_i(u_cuckoo.search_len), .half_i(u_cuckoo.search_half), .bucket_i(u_cuckoo.search_bucket), .way_i(u_cuckoo.search_way), .start_i(u_cuckoo.u_search.start_i), .check_valid_i(u_cuckoo.u_search.check_valid_q), .check_level_i(u_cuckoo.u_search.check_level_q), .check_pair_i(u_cuckoo.u_search.check_pair_q), .skip_i(u_cuckoo.u_search.issue_skip), .issue_level_i(u_cuckoo.u_search.issue_level_q), .issue_pair_i(u_cuckoo.u_search.issue_pair_q));
  bind inv_exact_path fill_flag_check #(.NUM_BANKS(NUM_BANKS), .BANK_ENTRIES(BANK_ENTRIES)) u_fill_flag_check (.clk_i(clk_i), .rst_ni(rst_ni), .write_a_i(acc_write_a), .write_b_i(acc_write_b), .row_a_i(acc_row_a), .row_b_i(acc_row_b), .wdata_i(acc_wdata), .flags_i(u_cuckoo.u_fill.full_q), .bank_i(u_cuckoo.bank), .check_valid_i(u_cuckoo.u_search.check_valid_q), .query_row_i(u_cuckoo.query_row), .query_full_i(u_cuckoo.query_full));

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  exact_model      model;
  longint unsigned cycle;
  longint unsigned max_cycles;
  int unsigned     checks;
  int unsigned     errors;
  string           test_name;
  string           test_base;

  localparam string TEST_NAMES[11] = '{
      "insert_load",
      "full_time",
      "random_ops",
      "insert_exists",
      "insert_full",
      "stash_full_kick_fail",
      "table_fill",
      "relocate_hit",
      "reset_mid",
      "kick_churn",
      "prefix_lengths"
  };

  function automatic void check(input bit condition, input string text);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR @%0d: %s", cycle, text);
    end
  endfunction

  // installed keys as given by the host, per bank
  inv_key_t    live_keys [MAX_BANKS] [$];
  inv_key_t    gone_keys [        $];
  int unsigned next_rule;

  function automatic logic [IP_ADDR_W-1:0] ipv4_mapped(input logic [31:0] address);
    return {80'h0, 16'hFFFF, address};
  endfunction

  // documentation prefix, a few sites and subnets, random interface IDs
  function automatic logic [IP_ADDR_W-1:0] ipv6_like();
    /* verilator no_inline_task */
    return {32'h2001_0DB8, 16'($urandom_range(3)), 16'($urandom_range(15)), $urandom(),
            $urandom()};
  endfunction

  // whole-key random values, with IPv4-mapped or IPv6-like addresses in
  // half of them
  function automatic inv_key_t random_key();
    /* verilator no_inline_task */
    inv_key_t value;
    for (int word = 0; word < KEY_W / 32; word++) begin
      value[word*32+:32] = $urandom();
    end
    case ($urandom_range(3))
      0: begin
        value.ip_src   = ipv4_mapped($urandom());
        value.ip_dst   = ipv4_mapped($urandom());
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

  // changes only the bits the bank's profile masks out
  function automatic inv_key_t with_noise(input int bank, input inv_key_t value);
    return value ^ (random_key() & ~model_mask(model.profile[bank]));
  endfunction

  function automatic int find_live(input int bank, input inv_key_t value);
    inv_key_t masked_value;
    masked_value = model.masked(bank, value);
    foreach (live_keys[bank][idx]) begin
      if (model.masked(bank, live_keys[bank][idx]) == masked_value) begin
        return idx;
      end
    end
    return -1;
  endfunction

  function automatic bit [RULE_ID_W-1:0] new_rule_id();
    next_rule = (next_rule + 1) % RULE_IDS;
    return RULE_ID_W'(next_rule);
  endfunction

  // ===========================================================================
  // Key stream
  // ===========================================================================
  int unsigned key_load;
  bit          two_of_three;
  bit          fixed_mode;
  inv_key_t    fixed_keys [$];
  inv_key_t    sweep_keys [$];

  function automatic inv_key_t pick_key();
    int unsigned choice;
    int          bank;
    if (fixed_mode) begin
      return fixed_keys[$urandom_range(fixed_keys.size()-1)];
    end
    choice = $urandom_range(99);
    bank   = $urandom_range(NUM_BANKS - 1);
    if ((choice < 60) && (live_keys[bank].size() != 0)) begin
      return with_noise(bank, live_keys[bank][$urandom_range(live_keys[bank].size()-1)]);
    end
    if ((choice < 75) && (gone_keys.size() != 0)) begin
      return gone_keys[$urandom_range(gone_keys.size()-1)];
    end
    return random_key();
  endfunction

  // ===========================================================================
  // Command under way
  // ===========================================================================
  bit                          cur_active;
  inv_cmd_t                    cur_cmd;
  expect_t                     cur_expect;
  inv_rule_op_t                op_log       [$];
  longint unsigned             op_issue     [$];
  longint unsigned             op_done      [$];
  int unsigned                 act_slots;
  int unsigned                 drain_slots;
  int unsigned                 other_slots;
  longint unsigned             commit_cycle;
  bit                          done_seen;
  inv_status_e                 done_status;
  logic            [CNT_W-1:0] done_data;
  longint unsigned             done_cycle;

  // rule op responder
  typedef enum int {
    RESP_IDLE,
    RESP_WAIT,
    RESP_SENT
  } resp_e;
  resp_e                           resp_state;
  int unsigned                     resp_delay;
  int unsigned                     resp_max_delay;
  inv_rule_op_t                    resp_op;

  // ===========================================================================
  // Per-cycle monitor, checker and driver
  // ===========================================================================
  inv_bank_hit_t   [NUM_BANKS-1:0] expect_ring    [RING];
  longint unsigned                 armed_at;

  function automatic void commit_slot();
    int bank;
    int idx;
    bank = int'(cur_cmd.bank);
    if (!cur_active) begin
      fail_now("commit slot with no command");
      return;
    end
    if (slot_act && slot_drain) begin
      fail_now("slot with both action and drain");
    end
    commit_cycle = cycle;
    if ($test$plusargs("trace")) begin
      $display("commit @%0d %s bank %0d rule %0d", cycle, cur_cmd.opcode.name(), bank, slot_rule);
    end
    unique case (cur_cmd.opcode)
      CMD_EXACT_INSERT: begin
        check(slot_act && !slot_drain, "insert commit carries the action only");
        check(slot_rule == cur_cmd.rule_id, $sformatf(
              "insert commit rule %0d, expected %0d", slot_rule, cur_cmd.rule_id));
        check((op_log.size() == 1) && (op_done.size() == 1) && (op_log[0].kind == RULE_PREP),
              "insert commit after its RULE_PREP is done");
        if (!model.rules[bank].exists(model.masked(bank, cur_cmd.key))) begin
          model.insert(bank, cur_cmd.key, '{rule_id: cur_cmd.rule_id, prio: cur_cmd.prio});
          live_keys[bank].push_back(cur_cmd.key);
        end
      end
      CMD_EXACT_MODIFY: begin
        check(slot_act && !slot_drain, "modify commit carries the action only");
        check(slot_rule == cur_expect.stored.rule_id, "modify commit names the stored rule");
        check((op_log.size() == 1) && (op_done.size() == 1) && (op_log[0].kind == RULE_TIMEOUT),
              "modify commit after its RULE_TIMEOUT is done");
        model.modify(bank, cur_cmd.key, cur_cmd.prio);
      end
      CMD_EXACT_DELETE: begin
        check(slot_drain && !slot_act, "delete commit drains only");
        check(op_log.size() == 0, "delete commit before RULE_DEACTIVATE");
        idx = find_live(bank, cur_cmd.key);
        if (idx >= 0) begin
          gone_keys.push_back(live_keys[bank][idx]);
          if (gone_keys.size() > GONE_KEEP) begin
            void'(gone_keys.pop_front());
          end
          live_keys[bank].delete(idx);
          model.remove(bank, cur_cmd.key);
        end
      end
      default: fail_now("commit slot of a command without one");
    endcase
    if (slot_act) begin
      act_slots++;
    end
    if (slot_drain) begin
      drain_slots++;
    end
  endfunction

  function automatic void fail_now(input string text);
    errors++;
    $display("ERROR @%0d: %s", cycle, text);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid    <= 1'b0;
      key          <= '0;
      cmd_valid    <= 1'b0;
      rule_op_done <= 1'b0;
      resp_state   <= RESP_IDLE;
      armed_at     <= '1;
    end else begin
      cycle++;
      if (cycle > max_cycles) begin
        $display("ERROR: watchdog after %0d cycles", cycle);
        $display("TEST FAILED");
        $fatal(1, "watchdog");
      end

      // hits of the key that entered EXACT_LAT cycles ago
      if ((armed_at != '1) && (cycle >= armed_at + EXACT_LAT)) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          inv_bank_hit_t want;
          want = expect_ring[(cycle-EXACT_LAT)%RING][bank];
          checks++;
          if (hit[bank] !== want) begin
            fail_now($sformatf(
                     "bank %0d hit %0b rule %0d prio %0d, expected %0b rule %0d prio %0d",
                     bank,
                     hit[bank].hit,
                     hit[bank].rule_id,
                     hit[bank].prio,
                     want.hit,
                     want.rule_id,
                     want.prio
                     ));
          end
        end
      end

      // expectation of this cycle's key against the rule set committed so far
      if (ready && (armed_at == '1)) begin
        armed_at <= cycle;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        expect_ring[cycle%RING][bank] = key_valid ? model.lookup(bank, key) : '0;
      end
      if (key_valid) begin
        check(ready, "key before ready");
      end

      // slots
      if (slot_gnt) begin
        if (slot_act || slot_drain) begin
          commit_slot();
        end else begin
          other_slots++;
        end
      end

      // rule ops: stats and age stand-in with a random delay
      unique case (resp_state)
        RESP_IDLE: begin
          if (rule_op_valid) begin
            if (!cur_active) begin
              fail_now("rule op with no command");
            end
            op_log.push_back(rule_op);
            op_issue.push_back(cycle);
            resp_op    = rule_op;
            resp_delay = $urandom_range(resp_max_delay);
            resp_state <= RESP_WAIT;
            if (resp_delay == 0) begin
              rule_op_done <= 1'b1;
              resp_state   <= RESP_SENT;
            end
          end
        end
        RESP_WAIT: begin
          check(rule_op_valid && (rule_op == resp_op), "rule op held until done");
          resp_delay--;
          if (resp_delay == 0) begin
            rule_op_done <= 1'b1;
            resp_state   <= RESP_SENT;
          end
        end
        default: begin
          op_done.push_back(cycle);
          rule_op_done <= 1'b0;
          resp_state   <= RESP_IDLE;
        end
      endcase

      // completion
      if (cmd_done) begin
        if (!cur_active || !cmd_valid) begin
          fail_now("completion with no command");
        end
        done_seen   = 1'b1;
        done_status = cmd_status;
        done_data   = cmd_data;
        done_cycle  = cycle;
        cmd_valid <= 1'b0;
      end

      // next key
      if (!ready) begin
        key_valid <= 1'b0;
      end else if (sweep_keys.size() != 0) begin
        key_valid <= 1'b1;
        key       <= sweep_keys.pop_front();
      end else if (two_of_three ? ((cycle % 3) != 0) : ($urandom_range(99) < key_load)) begin
        key_valid <= 1'b1;
        key       <= pick_key();
      end else begin
        key_valid <= 1'b0;
        key       <= random_key();
      end
    end
  end

  // ===========================================================================
  // Lookup stage: bank 0 addresses both halves for a key exactly
  // LOOKUP_STAGE cycles after the key
  // ===========================================================================
  logic            [LOOKUP_STAGE:0] stage_valid;
  inv_key_t        [LOOKUP_STAGE:0] stage_key;
  int unsigned                      stage_checks;
  longint unsigned                  profile_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[LOOKUP_STAGE-1:0], key_valid};
      stage_key   <= {stage_key[LOOKUP_STAGE-1:0], key};
      // a key that straddles a profile change is hashed with a mix of both
      if (stage_valid[LOOKUP_STAGE-1] && (cycle > profile_cycle + LOOKUP_STAGE + 1)) begin
        stage_checks++;
        check(
            u_dut.g_bank[0].u_exact.table_a_req && !u_dut.g_bank[0].u_exact.table_a_we
              && u_dut.g_bank[0].u_exact.table_b_req && !u_dut.g_bank[0].u_exact.table_b_we
              && (u_dut.g_bank[0].u_exact.table_a_addr
                  == ROW_BITS'(model.row_a(
            0, model.masked(0, stage_key[LOOKUP_STAGE-1])
            ))) && (u_dut.g_bank[0].u_exact.table_b_addr == ROW_BITS'(model.row_b(
            0, model.masked(0, stage_key[LOOKUP_STAGE-1])))),
            "bank 0 reads the key's buckets at the lookup stage");
      end
    end
  end

  // ===========================================================================
  // Table write monitor
  // ===========================================================================
  int unsigned                 table_writes[NUM_BANKS];
  int unsigned                 table_reads [NUM_BANKS];
  int unsigned                 cmd_writes  [NUM_BANKS];
  time                         cmd_start;
  bit          [RULE_ID_W-1:0] watch_rule;
  bit                          watch_on;
  int unsigned                 watch_places[string];

  always @(posedge clk) begin
    if ($test$plusargs("trace") && u_dut.u_cuckoo.u_search.done_o) begin
      $display("search @%0t found %0d len %0d half %0d buckets %p ways %p pair %0h", $time,
               u_dut.u_cuckoo.u_search.found_o, u_dut.u_cuckoo.u_search.path_len_o,
               u_dut.u_cuckoo.u_search.path_half_o, u_dut.u_cuckoo.u_search.path_bucket_o,
               u_dut.u_cuckoo.u_search.path_way_o, u_dut.u_cuckoo.u_search.found_pair_q);
    end
  end

  // shadow of every half table and stash, kept from the engine's writes
  inv_bucket_t      shadow_a    [NUM_BANKS][         ROWS];
  inv_bucket_t      shadow_b    [NUM_BANKS][         ROWS];
  inv_exact_entry_t shadow_stash[NUM_BANKS][STASH_ENTRIES];

  function automatic void clear_shadow();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int row = 0; row < ROWS; row++) begin
        shadow_a[bank][row] = '0;
        shadow_b[bank][row] = '0;
      end
      for (int entry = 0; entry < STASH_ENTRIES; entry++) begin
        shadow_stash[bank][entry] = '0;
      end
    end
  endfunction

  // every valid entry is a live rule in one of its own places, and every
  // live rule has exactly one entry
  function automatic void audit(input int bank);
    int unsigned entries;
    inv_exact_entry_t entry;
    entries = 0;
    for (int row = 0; row < ROWS; row++) begin
      for (int way = 0; way < WAYS; way++) begin
        for (int half = 0; half < 2; half++) begin
          entry = half ? shadow_b[bank][row][way] : shadow_a[bank][row][way];
          if (entry.valid) begin
            entries++;
            check(model.rules[bank].exists(entry.key
                  ) && (model.rules[bank][entry.key] == rule_t'({entry.rule_id, entry.prio})) &&
                      ((half ? model.row_b(
                  bank, entry.key) : model.row_a(bank, entry.key)) == row), $sformatf(
                  "audit: bank %0d half %0d row %0d way %0d holds rule %0d",
                  bank,
                  half,
                  row,
                  way,
                  entry.rule_id
                  ));
          end
        end
      end
    end
    for (int idx = 0; idx < STASH_ENTRIES; idx++) begin
      entry = shadow_stash[bank][idx];
      if (entry.valid) begin
        entries++;
        check(model.rules[bank].exists(entry.key
              ) && (model.rules[bank][entry.key] == rule_t'({entry.rule_id, entry.prio})),
              $sformatf("audit: bank %0d stash %0d holds rule %0d", bank, idx, entry.rule_id));
      end
    end
    check(entries == model.count(bank), $sformatf(
          "audit: bank %0d holds %0d entries, expected %0d", bank, entries, model.count(bank)));
  endfunction

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_watch
    always @(posedge clk) begin
      if (rst_n) begin
        if (u_dut.acc_write_a[bank]) begin
          shadow_a[bank][u_dut.acc_row_a] = u_dut.acc_wdata;
        end
        if (u_dut.acc_write_b[bank]) begin
          shadow_b[bank][u_dut.acc_row_b] = u_dut.acc_wdata;
        end
        if (u_dut.stash_write[bank]) begin
          shadow_stash[bank][u_dut.stash_idx] = u_dut.stash_wdata;
        end
        // a write lands three cycles after its grant
        if (u_dut.acc_write_a[bank] || u_dut.acc_write_b[bank] || u_dut.stash_write[bank]) begin
          table_writes[bank]++;
          if ($time >= cmd_start + 3 * CLK_PERIOD) begin
            cmd_writes[bank]++;
          end
        end
        if (u_dut.acc_read[bank]) begin
          table_reads[bank]++;
        end
        if ($test$plusargs("trace") && (u_dut.acc_write_a[bank] || u_dut.acc_write_b[bank])) begin
          $display("write @%0t bank %0d half %0d row %0d rules %0d:%0d %0d:%0d %0d:%0d %0d:%0d",
                   $time, bank, u_dut.acc_write_b[bank],
                   u_dut.acc_write_b[bank] ? u_dut.acc_row_b : u_dut.acc_row_a,
                   u_dut.acc_wdata[0].valid, u_dut.acc_wdata[0].rule_id, u_dut.acc_wdata[1].valid,
                   u_dut.acc_wdata[1].rule_id, u_dut.acc_wdata[2].valid, u_dut.acc_wdata[2].rule_id,
                   u_dut.acc_wdata[3].valid, u_dut.acc_wdata[3].rule_id);
        end
        if ($test$plusargs("trace") && u_dut.acc_read[bank]) begin
          $display("read @%0t bank %0d rows %0d %0d", $time, bank, u_dut.acc_row_a,
                   u_dut.acc_row_b);
        end
        if (watch_on && (u_dut.acc_write_a[bank] || u_dut.acc_write_b[bank])) begin
          for (int way = 0; way < WAYS; way++) begin
            if (u_dut.acc_wdata[way].valid && (u_dut.acc_wdata[way].rule_id == watch_rule)) begin
              watch_places[$sformatf(
                  "%0d/%0d/%0d/%0d",
                  bank,
                  u_dut.acc_write_b[bank],
                  u_dut.acc_write_b[bank]?u_dut.acc_row_b : u_dut.acc_row_a,
                  way
              )] = 1;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Commands
  // ===========================================================================
  function automatic inv_cmd_t make_cmd(input inv_opcode_e opcode, input int bank,
                                        input inv_key_t value, input bit [RULE_ID_W-1:0] rule,
                                        input bit [PRIO_W-1:0] prio);
    /* verilator no_inline_task */
    inv_cmd_t command;
    command = '0;
    command.opcode = opcode;
    command.tag = TAG_W'($urandom());
    command.bank = BANK_W'(bank);
    command.rule_id = rule;
    command.prio = prio;
    command.timeout = TIMEOUT_W'($urandom());
    command.key = value;
    command.mask = random_key();
    command.action = inv_action_t'({
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    });
    return command;
  endfunction

  int unsigned     status_count  [inv_status_e];
  longint unsigned longest       [inv_status_e];
  longint unsigned start_cycle;
  longint unsigned last_cycles;

  // Inserts that ran a kick search and completed OK, counted by the moves of
  // their path (0 for the stash after a failed search) since the last report
  // and in the whole test. Each must complete within the insert bound.
  localparam int unsigned INSERT_BOUND = 500;

  int              search_moves;
  int unsigned     kick_inserts  [5];
  int unsigned     kick_total    [5];
  longint unsigned kick_worst;
  longint unsigned kick_total_worst;

  // every kick search by the moves of its path, 0 when it found none
  int unsigned search_starts;
  int unsigned search_levels[5];

  always @(posedge clk) begin : search_watch
    int moves;
    if (rst_n && u_dut.u_cuckoo.u_search.done_o) begin
      moves = u_dut.u_cuckoo.u_search.found_o ? int'(u_dut.u_cuckoo.u_search.path_len_o) : 0;
      search_starts++;
      search_levels[moves]++;
      if (cur_active) search_moves = moves;
    end
  end

  function automatic void time_kick_insert();
    string placed;
    placed = (search_moves != 0) ? $sformatf("after a path of %0d moves", search_moves)
                                 : "into the stash after a failed kick search";
    kick_inserts[search_moves]++;
    kick_total[search_moves]++;
    if (last_cycles > kick_worst) kick_worst = last_cycles;
    if (last_cycles > kick_total_worst) kick_total_worst = last_cycles;
    check(last_cycles <= INSERT_BOUND, $sformatf(
          "insert OK %s took %0d cycles, more than %0d", placed, last_cycles, INSERT_BOUND));
  endfunction

  function automatic void report_kicks(input string label, input bit whole_test);
    int unsigned counts[5];
    longint unsigned worst;
    counts = whole_test ? kick_total : kick_inserts;
    worst  = whole_test ? kick_total_worst : kick_worst;
    if (counts.sum() == 0) begin
      $display("%s: no insert ran a kick search and completed OK", label);
    end else begin
      $display("%s: OK after a kick search, paths of 1, 2, 3 and 4 moves %0d %0d %0d %0d, %s %0d",
               label, counts[1], counts[2], counts[3], counts[4], "stash after a failed search",
               counts[0]);
      $display("%s: worst OK insert after a kick search %0d cycles, bound %0d", label, worst,
               INSERT_BOUND);
    end
    foreach (kick_inserts[moves]) kick_inserts[moves] = 0;
    kick_worst = 0;
  endfunction

  // One process runs every command, so its checks exist once in the build.
  inv_cmd_t        server_cmd;
  int unsigned     audit_every;
  int unsigned     audit_count;
  int unsigned     reset_count;
  bit              server_go;
  bit              aborted;
  inv_status_e     server_status;

  task automatic run_cmd(input inv_cmd_t command, output inv_status_e status);
    server_cmd = command;
    server_go  = 1'b1;
    wait (!server_go);
    status = server_status;
  endtask

  initial begin : command_server
    server_go = 1'b0;
    forever begin
      wait (server_go);
      execute_cmd(server_cmd, server_status);
      server_go = 1'b0;
    end
  end

  task automatic execute_cmd(input inv_cmd_t command, output inv_status_e status);
    int bank;
    bit status_ok;
    int unsigned resets_seen;
    bank = int'(command.bank);
    // After a reset the command goes out in the first ready cycle. A command
    // issued in the time step that asserts the reset sees ready before the
    // reset has reached it, so the reset itself is checked too.
    if (!ready || !rst_n) begin
      @(posedge ready);
    end else begin
      @(posedge clk);
    end
    aborted    = 1'b0;
    cur_cmd    = command;
    cur_expect = model.predict(command);
    op_log.delete();
    op_issue.delete();
    op_done.delete();
    act_slots   = 0;
    drain_slots = 0;
    other_slots = 0;
    done_seen   = 1'b0;
    cur_active  = 1'b1;
    foreach (cmd_writes[idx]) begin
      cmd_writes[idx] = 0;
    end
    cmd_start    = $time;
    start_cycle  = cycle;
    search_moves = -1;
    cmd_valid <= 1'b1;
    cmd       <= command;
    wait (done_seen);
    cur_active = 1'b0;
    status     = done_status;
    if (aborted) begin
      return;
    end
    status_count[status]++;
    last_cycles = done_cycle - start_cycle;
    if (done_cycle - start_cycle > longest[status]) begin
      longest[status] = done_cycle - start_cycle;
    end
    if ((command.opcode == CMD_EXACT_INSERT) && (status == ST_OK) && (search_moves >= 0)) begin
      time_kick_insert();
    end

    // status
    if ((cur_expect.status == ST_OK) && (command.opcode == CMD_EXACT_INSERT)) begin
      status_ok = (status == ST_OK) || ((status == ST_FULL) && cur_expect.full_allowed);
    end else begin
      status_ok = (status == cur_expect.status);
    end
    check(status_ok, $sformatf(
          "%s bank %0d: status %s, expected %s%s",
          command.opcode.name(),
          bank,
          status.name(),
          cur_expect.status.name(),
          cur_expect.full_allowed ? " or FULL" : ""
          ));
    check(done_data == '0, "completion data is zero");

    // side effects by outcome
    if (status == ST_OK) begin
      unique case (command.opcode)
        CMD_EXACT_INSERT: begin
          check((act_slots == 1) && (drain_slots == 0), "insert has one commit slot");
          check(
              (op_log.size() == 1) && (op_log[0].kind == RULE_PREP)
                && (op_log[0].rule_id == command.rule_id)
                && (op_log[0].timeout == command.timeout),
              "insert issues RULE_PREP");
        end
        CMD_EXACT_MODIFY: begin
          check((act_slots == 1) && (drain_slots == 0), "modify has one commit slot");
          check(
              (op_log.size() == 1) && (op_log[0].kind == RULE_TIMEOUT)
                && (op_log[0].rule_id == cur_expect.stored.rule_id)
                && (op_log[0].timeout == command.timeout),
              "modify issues RULE_TIMEOUT");
        end
        CMD_EXACT_DELETE: begin
          check((act_slots == 0) && (drain_slots == 1), "delete has one drain slot");
          check(
              (op_log.size() == 1) && (op_log[0].kind == RULE_DEACTIVATE)
                && (op_log[0].rule_id == cur_expect.stored.rule_id)
                && (op_issue[0] > commit_cycle),
              "delete issues RULE_DEACTIVATE after its slot");
          check((op_done.size() == 1) && (op_done[0] < done_cycle),
                "delete completes after RULE_DEACTIVATE");
        end
        default: begin
          check(
              (act_slots == 0) && (drain_slots == 0) && (op_log.size() == 0) && (other_slots == 0),
              "profile set uses no slot or rule op");
          model.set_profile(bank, command.profile);
          profile_cycle = cycle;
        end
      endcase
    end else begin
      check((act_slots == 0) && (drain_slots == 0) && (op_log.size() == 0), $sformatf(
            "%s leaves tables and rules alone", status.name()));
      if (bank < NUM_BANKS) begin
        check(cmd_writes[bank] == 0, $sformatf("%s writes no table row", status.name()));
      end
    end
    // Audit the table once the last write has landed. A reset in those
    // cycles can cut off the last write, and clears the model anyway.
    audit_count++;
    if ((bank < NUM_BANKS) && (audit_count % audit_every == 0)) begin
      resets_seen = reset_count;
      repeat (3) @(posedge clk);
      if ((reset_count == resets_seen) && rst_n) begin
        audit(bank);
      end
    end
    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "%s failed", command.opcode.name());
    end
  endtask

  task automatic insert(input int bank, input inv_key_t value, input bit [PRIO_W-1:0] prio,
                        output inv_status_e status);
    run_cmd(make_cmd(CMD_EXACT_INSERT, bank, value, new_rule_id(), prio), status);
  endtask

  task automatic expect_insert(input int bank, input inv_key_t value, input inv_status_e want);
    inv_status_e status;
    insert(bank, value, PRIO_W'($urandom()), status);
    check(status == want, $sformatf("insert status %s, expected %s", status.name(), want.name()));
  endtask

  task automatic delete_key(input int bank, input inv_key_t value, output inv_status_e status);
    run_cmd(make_cmd(CMD_EXACT_DELETE, bank, value, '0, '0), status);
  endtask

  task automatic modify_key(input int bank, input inv_key_t value, input bit [PRIO_W-1:0] prio,
                            output inv_status_e status);
    run_cmd(make_cmd(CMD_EXACT_MODIFY, bank, value, RULE_ID_W'($urandom()), prio), status);
  endtask

  task automatic set_profile(input int bank, input inv_profile_t prof, output inv_status_e status);
    inv_cmd_t command;
    command         = make_cmd(CMD_PROFILE_SET, bank, random_key(), '0, '0);
    command.profile = prof;
    run_cmd(command, status);
  endtask

  // ===========================================================================
  // Profiles and chosen keys
  // ===========================================================================
  // any length, an IPv4 length (96 + n) or one of the edge lengths
  function automatic logic [7:0] random_prefix();
    case ($urandom_range(2))
      0:       return 8'($urandom_range(LONGEST_PREFIX));
      1:       return 8'(96 + $urandom_range(32));
      default: return 8'(PREFIX_CASES[$urandom_range($size(PREFIX_CASES) - 1)]);
    endcase
  endfunction

  function automatic inv_profile_t random_profile(input bit with_l4);
    inv_profile_t prof;
    prof.field_en              = NUM_FIELDS'($urandom());
    prof.src_prefix            = random_prefix();
    prof.dst_prefix            = random_prefix();
    prof.seed                  = $urandom();
    prof.field_en[FLD_ETH_SRC] = 1'b1;
    if (with_l4) begin
      prof.field_en[FLD_L4_SRC] = 1'b1;
      prof.field_en[FLD_L4_DST] = 1'b1;
    end
    return prof;
  endfunction

  function automatic inv_profile_t full_profile();
    inv_profile_t prof;
    prof.field_en   = '1;
    prof.src_prefix = 8'(LONGEST_PREFIX);
    prof.dst_prefix = 8'(LONGEST_PREFIX);
    prof.seed       = $urandom();
    return prof;
  endfunction

  // a fresh key of the bank hashing to rows (row_a, row_b)
  function automatic inv_key_t key_at(input int bank, input int unsigned row_a,
                                      input int unsigned row_b);
    bit [31:0] target;
    inv_key_t value;
    target               = $urandom();
    target[ROW_BITS-1:0] = ROW_BITS'(row_a);
    target[16+:ROW_BITS] = ROW_BITS'(row_b);
    value                = model.key_with_hash(bank, random_key(), target);
    if ((model.row_a(bank, value) != row_a) || (model.row_b(bank, value) != row_b)) begin
      $fatal(1, "key_at: hash solve failed");
    end
    return value;
  endfunction

  function automatic int unsigned random_row();
    return $urandom_range(ROWS - 1);
  endfunction

  // ===========================================================================
  // Sequencing helpers
  // ===========================================================================
  task automatic idle(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic sweep_live();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      foreach (live_keys[bank][idx]) begin
        sweep_keys.push_back(with_noise(bank, live_keys[bank][idx]));
      end
    end
    while (sweep_keys.size() != 0) begin
      @(posedge clk);
    end
    idle(EXACT_LAT + 2);
  endtask

  task automatic reset_dut();
    #3;
    $display("reset at cycle %0d", cycle);
    rst_n = 1'b0;
    reset_count++;
    if (cur_active) begin
      aborted   = 1'b1;
      done_seen = 1'b1;
    end
    idle(3);
    model.reset();
    clear_shadow();
    for (int bank = 0; bank < MAX_BANKS; bank++) begin
      live_keys[bank].delete();
    end
    gone_keys.delete();
    sweep_keys.delete();
    #1;
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  int unsigned hot_row_a;
  int unsigned hot_row_b;
  bit          stop_ops;

  task automatic random_setup();
    inv_status_e status;
    inv_cmd_t    command;
    int          bank;

    // every bank gets a profile, bank 0 with the ports for chosen keys
    for (bank = 0; bank < NUM_BANKS; bank++) begin
      set_profile(bank, random_profile(bank == 0), status);
    end
    hot_row_a = random_row();
    hot_row_b = random_row();

    // argument checks
    command = make_cmd(CMD_PROFILE_SET, 0, random_key(), '0, '0);
    command.profile = random_profile(1'b1);
    command.profile.src_prefix = 8'(LONGEST_PREFIX + 1 + $urandom_range(254 - LONGEST_PREFIX));
    run_cmd(command, status);
    run_cmd(make_cmd(CMD_EXACT_INSERT, 0, random_key(), RULE_ID_W'(RULE_IDS), '0), status);
    run_cmd(make_cmd(CMD_NOP, 0, random_key(), '0, '0), status);
    if (NUM_BANKS < MAX_BANKS) begin
      run_cmd(make_cmd(CMD_EXACT_INSERT, NUM_BANKS, random_key(), '0, '0), status);
      run_cmd(make_cmd(CMD_EXACT_DELETE, MAX_BANKS - 1, random_key(), '0, '0), status);
    end
  endtask

  task automatic random_loop(input int unsigned ops);
    inv_status_e status;
    inv_cmd_t    command;
    inv_key_t    value;
    int          bank;
    int unsigned choice;

    for (int unsigned op = 0; (op < ops) && !stop_ops; op++) begin
      choice = $urandom_range(99);
      bank   = $urandom_range(NUM_BANKS - 1);
      if (choice < 30) begin
        insert(bank, random_key(), PRIO_W'($urandom()), status);
      end else if (choice < 50) begin
        // chosen keys crowd a few rows of bank 0, so kicks and the stash are used
        value = key_at(
            0,
            (hot_row_a + $urandom_range(
                HOT_ROWS - 1
            )) % ROWS,
            (hot_row_b + $urandom_range(
                HOT_ROWS - 1)) % ROWS
        );
        insert(0, value, PRIO_W'($urandom()), status);
      end else if (choice < 55) begin
        if (live_keys[bank].size() != 0) begin
          value = with_noise(bank, live_keys[bank][$urandom_range(live_keys[bank].size()-1)]);
          insert(bank, value, PRIO_W'($urandom()), status);
        end
      end else if (choice < 72) begin
        if ((live_keys[bank].size() != 0) && ($urandom_range(9) < 8)) begin
          value = with_noise(bank, live_keys[bank][$urandom_range(live_keys[bank].size()-1)]);
        end else begin
          value = random_key();
        end
        delete_key(bank, value, status);
      end else if (choice < 88) begin
        if ((live_keys[bank].size() != 0) && ($urandom_range(9) < 8)) begin
          value = with_noise(bank, live_keys[bank][$urandom_range(live_keys[bank].size()-1)]);
        end else begin
          value = random_key();
        end
        modify_key(bank, value, PRIO_W'($urandom()), status);
      end else if (choice < 92) begin
        set_profile(bank, random_profile(bank == 0), status);
      end else if (choice < 94) begin
        // empty a bank, then give it a new profile
        bank = 1 + $urandom_range(NUM_BANKS - 2);
        while (live_keys[bank].size() != 0) begin
          delete_key(bank, live_keys[bank][0], status);
        end
        set_profile(bank, random_profile(1'b0), status);
      end else if (choice < 97) begin
        command = make_cmd(CMD_EXACT_INSERT, bank, random_key(), '0, PRIO_W'($urandom()));
        command.rule_id = RULE_ID_W'(RULE_IDS + $urandom_range(100));
        run_cmd(command, status);
      end else begin
        command =
            make_cmd(inv_opcode_e'($urandom_range(15)), bank, random_key(), new_rule_id(), '0);
        if (command.opcode inside {CMD_EXACT_INSERT, CMD_EXACT_DELETE, CMD_EXACT_MODIFY,
                                   CMD_PROFILE_SET}) begin
          command.opcode = CMD_NOP;
        end
        run_cmd(command, status);
      end
    end
  endtask

  function automatic int unsigned ops_arg();
    int unsigned ops;
    if (!$value$plusargs("ops=%d", ops)) begin
      ops = 2000;
    end
    return ops;
  endfunction

  task automatic test_random_ops();
    random_setup();
    random_loop(ops_arg());
    sweep_live();
  endtask

  // inserts and deletes churn a few crowded rows, so most inserts search
  task automatic test_kick_churn();
    inv_status_e status;
    int unsigned ops;
    int unsigned rows;
    ops       = ops_arg();
    hot_row_a = random_row();
    hot_row_b = random_row();
    set_profile(0, full_profile(), status);
    for (int unsigned op = 0; op < ops; op++) begin
      rows = 2 + (op / 256) % 4;
      if ((live_keys[0].size() != 0) && ($urandom_range(99) < 40)) begin
        delete_key(0, live_keys[0][$urandom_range(live_keys[0].size()-1)], status);
      end else begin
        insert(0, key_at(
               0,
               (hot_row_a + $urandom_range(
                   rows - 1
               )) % ROWS,
               (hot_row_b + $urandom_range(
                   rows - 1)) % ROWS
               ), PRIO_W'($urandom()), status);
      end
    end
    sweep_live();
  endtask

  // reset at a random point under keys and commands, then start over
  task automatic test_reset_mid();
    int unsigned ops;
    bit          loop_done;
    ops = ops_arg();
    for (int round = 0; round < 3; round++) begin
      stop_ops  = 1'b0;
      loop_done = 1'b0;
      fork
        begin
          random_setup();
          random_loop(ops);
          loop_done = 1'b1;
        end
        begin
          idle($urandom_range(500, 500 + 20 * ops));
          wait (cur_active || loop_done);
          stop_ops = 1'b1;
          reset_dut();
          check(!ready, "not ready in the sweep after reset");
        end
      join
      random_setup();
      random_loop(ops / 4);
      sweep_live();
    end
  endtask

  task automatic test_insert_exists();
    inv_status_e status;
    inv_key_t    first;
    inv_key_t    crowd [$];
    inv_profile_t prof;
    int unsigned row_a;
    int unsigned row_b;

    set_profile(0, full_profile(), status);
    prof                       = random_profile(1'b0);
    prof.field_en              = '0;
    prof.field_en[FLD_ETH_SRC] = 1'b1;
    prof.field_en[FLD_IP_SRC]  = 1'b1;
    prof.src_prefix            = 8'(96 + 24);
    set_profile(1, prof, status);

    // same key again, also with other bits outside the mask
    first = random_key();
    expect_insert(0, first, ST_OK);
    idle(40);
    expect_insert(0, first, ST_EXISTS);
    expect_insert(1, first, ST_OK);
    expect_insert(1, with_noise(1, first), ST_EXISTS);
    expect_insert(0, with_noise(0, first), ST_EXISTS);
    idle(40);

    // nine keys on one bucket pair: eight in the table, one in the stash
    row_a = random_row();
    row_b = random_row();
    for (int idx = 0; idx < 9; idx++) begin
      crowd.push_back(key_at(0, row_a, row_b));
      expect_insert(0, crowd[idx], ST_OK);
    end
    foreach (crowd[idx]) begin
      expect_insert(0, crowd[idx], ST_EXISTS);
    end

    // modify and delete every one of them, then insert again
    foreach (crowd[idx]) begin
      modify_key(0, crowd[idx], PRIO_W'($urandom()), status);
      check(status == ST_OK, "modify of a crowded key");
    end
    idle(40);
    foreach (crowd[idx]) begin
      delete_key(0, crowd[idx], status);
      check(status == ST_OK, "delete of a crowded key");
      delete_key(0, crowd[idx], status);
      check(status == ST_NOT_FOUND, "second delete finds nothing");
      modify_key(0, crowd[idx], '0, status);
      check(status == ST_NOT_FOUND, "modify after delete finds nothing");
    end
    foreach (crowd[idx]) begin
      expect_insert(0, crowd[idx], ST_OK);
    end
    sweep_live();
  endtask

  task automatic test_insert_full();
    inv_status_e status;
    inv_key_t    crowd [$];
    int unsigned row_a;
    int unsigned row_b;

    set_profile(0, full_profile(), status);
    row_a = random_row();
    row_b = random_row();

    // eight in the buckets, eight in the stash, then nothing
    for (int idx = 0; idx < 2 * WAYS + STASH_ENTRIES + 2; idx++) begin
      crowd.push_back(key_at(0, row_a, row_b));
    end
    for (int idx = 0; idx < 2 * WAYS + STASH_ENTRIES; idx++) begin
      expect_insert(0, crowd[idx], ST_OK);
    end
    expect_insert(0, crowd[16], ST_FULL);
    expect_insert(0, crowd[17], ST_FULL);
    sweep_live();

    // a freed place takes the next key
    delete_key(0, crowd[3], status);
    check(status == ST_OK, "delete in a full pair");
    expect_insert(0, crowd[16], ST_OK);
    expect_insert(0, crowd[17], ST_FULL);
    delete_key(0, crowd[12], status);
    check(status == ST_OK, "delete in a full stash");
    expect_insert(0, crowd[17], ST_OK);
    expect_insert(0, crowd[3], ST_FULL);
    sweep_live();
  endtask

  task automatic test_stash_full_kick_fail();
    inv_status_e status;
    inv_key_t    value;
    int unsigned rows_a [2];
    int unsigned rows_b [2];
    int unsigned reads_before;

    set_profile(0, full_profile(), status);
    rows_a[0] = random_row();
    rows_a[1] = (rows_a[0] + 1 + $urandom_range(ROWS - 2)) % ROWS;
    rows_b[0] = random_row();
    rows_b[1] = (rows_b[0] + 1 + $urandom_range(ROWS - 2)) % ROWS;

    // four buckets closed under moves: four keys of every pair fill them
    for (int round = 0; round < WAYS; round++) begin
      for (int pair = 0; pair < 4; pair++) begin
        expect_insert(0, key_at(0, rows_a[pair/2], rows_b[pair%2]), ST_OK);
      end
    end

    // more keys of the closed buckets go to the stash
    for (int idx = 0; idx < STASH_ENTRIES; idx++) begin
      expect_insert(0, key_at(0, rows_a[$urandom_range(1)], rows_b[$urandom_range(1)]), ST_OK);
    end

    // the search walks all four levels and finds no path
    for (int idx = 0; idx < 3; idx++) begin
      reads_before = table_reads[0];
      value        = key_at(0, rows_a[idx%2], rows_b[idx/2]);
      expect_insert(0, value, ST_FULL);
      check(table_reads[0] - reads_before >= 2 * WAYS + 2, $sformatf(
            "kick search read %0d pairs", table_reads[0] - reads_before));
    end
    sweep_live();
  endtask

  task automatic test_table_fill();
    inv_status_e status;
    bit          filled    [NUM_BANKS];
    int unsigned left;
    int          bank;
    int unsigned occupancy;

    key_load = 33;
    for (bank = 0; bank < NUM_BANKS; bank++) begin
      set_profile(bank, random_profile(1'b0), status);
      filled[bank] = 1'b0;
    end
    left = NUM_BANKS;
    while (left != 0) begin
      bank = $urandom_range(NUM_BANKS - 1);
      if (filled[bank]) begin
        continue;
      end
      insert(bank, random_key(), PRIO_W'($urandom()), status);
      if (status == ST_FULL) begin
        occupancy = model.count(bank);
        $display("bank %0d: first FULL at %0d of %0d entries (%0d.%0d%%)", bank, occupancy,
                 BANK_ENTRIES, occupancy * 100 / BANK_ENTRIES,
                 (occupancy * 1000 / BANK_ENTRIES) % 10);
        check(occupancy * 10 >= BANK_ENTRIES * 9, $sformatf(
              "bank %0d reaches 90%% before its first FULL", bank));
        filled[bank] = 1'b1;
        left--;
      end
    end
    sweep_live();
  endtask

  // Insert and FULL times with every bank at 85% and keys on two cycles of
  // three. The host may insert one rule every 500 cycles and a doorbell that
  // finds the 8-entry command FIFO full is refused, so the mean must stay
  // below the interval and the queue formed by the measured times must stay
  // below the FIFO depth. A FULL result that alone outlasts eight intervals
  // would fill the FIFO behind it.
  localparam int unsigned INSERT_INTERVAL = 500;
  localparam int unsigned CMD_FIFO = 8;

  task automatic report_times(input string label, ref longint unsigned times[$]);
    longint unsigned sum;
    longint unsigned worst;
    longint unsigned sorted[$];
    sum   = 0;
    worst = 0;
    foreach (times[idx]) begin
      sum += times[idx];
      if (times[idx] > worst) worst = times[idx];
    end
    sorted = times;
    sorted.sort();
    if (times.size() != 0) begin
      $display("%s: %0d inserts, mean %0d.%0d cycles, median %0d, 99th percentile %0d, worst %0d",
               label, times.size(), sum / times.size(), (sum * 10 / times.size()) % 10,
               sorted[sorted.size()/2], sorted[sorted.size()*99/100], worst);
    end else begin
      $display("%s: no inserts", label);
    end
  endtask

  task automatic test_insert_load();
    inv_status_e     status;
    int unsigned     target;
    int unsigned     samples;
    int unsigned     bank;
    int unsigned     victim;
    int unsigned     searched;
    longint unsigned ok_times   [$];
    longint unsigned full_times [$];
    longint unsigned near_times [$];
    longint unsigned sum;
    longint unsigned arrival;
    longint unsigned finish;
    longint unsigned starts     [$];
    int unsigned     waiting;
    int unsigned     most_waiting;
    bit              filled     [NUM_BANKS];
    int unsigned     left;

    if (!$value$plusargs("samples=%d", samples)) begin
      samples = 400;
    end
    // +random_keys offers a key on 66% of the cycles at random instead
    two_of_three = !$test$plusargs("random_keys");
    for (bank = 0; bank < NUM_BANKS; bank++) begin
      set_profile(bank, random_profile(1'b0), status);
    end

    // fill every bank to 85% with random keys
    target = (BANK_ENTRIES * 85 + 99) / 100;
    for (bank = 0; bank < NUM_BANKS; bank++) begin
      while (model.count(bank) < target) begin
        insert(bank, random_key(), PRIO_W'($urandom()), status);
        check(status == ST_OK, $sformatf("bank %0d: %s below 85%%", bank, status.name()));
      end
    end
    $display("insert_load: every bank at %0d of %0d entries", target, BANK_ENTRIES);
    report_kicks("insert_load fill to 85%", 1'b0);

    // inserts at 85%, each followed by an unmeasured delete that keeps the load
    search_starts = 0;
    foreach (search_levels[idx]) search_levels[idx] = 0;
    for (int unsigned idx = 0; idx < samples; idx++) begin
      bank = idx % NUM_BANKS;
      insert(bank, random_key(), PRIO_W'($urandom()), status);
      if (status == ST_OK) begin
        ok_times.push_back(last_cycles);
      end else begin
        check(status == ST_FULL, $sformatf("insert at 85%%: %s", status.name()));
        full_times.push_back(last_cycles);
      end
      while (model.count(bank) > target) begin
        victim = $urandom_range(live_keys[bank].size() - 1);
        delete_key(bank, live_keys[bank][victim], status);
        check(status == ST_OK, "delete of a live key");
      end
    end
    searched = search_starts;
    report_times("insert_load at 85%", ok_times);
    report_kicks("insert_load at 85%", 1'b0);
    $display("insert_load: %0d of %0d inserts searched, %0d without a path", searched, samples,
             search_levels[0]);
    $display("insert_load: paths of 1, 2, 3 and 4 moves: %0d %0d %0d %0d", search_levels[1],
             search_levels[2], search_levels[3], search_levels[4]);

    // the command queue under one insert every 500 cycles, from the measured times
    arrival = 0;
    finish = 0;
    most_waiting = 0;
    sum = 0;
    foreach (ok_times[idx]) begin
      sum += ok_times[idx];
      arrival = idx * INSERT_INTERVAL;
      starts.push_back((finish > arrival) ? finish : arrival);
      finish = starts[idx] + ok_times[idx];
      waiting = 0;
      foreach (starts[prior]) begin
        if (starts[prior] > arrival) waiting++;
      end
      if (waiting > most_waiting) most_waiting = waiting;
    end
    $display("insert_load: at one insert every %0d cycles at most %0d commands wait",
             INSERT_INTERVAL, most_waiting);
    check(ok_times.size() != 0, "inserts measured at 85%");
    check(sum < longint'(ok_times.size()) * INSERT_INTERVAL, $sformatf(
          "mean insert time at 85%% is %0d cycles, not below the insert interval",
          sum / ((ok_times.size() != 0) ? ok_times.size() : 1)));
    check(most_waiting < CMD_FIFO, $sformatf(
          "%0d commands wait at one insert every %0d cycles", most_waiting, INSERT_INTERVAL));

    // on to the first FULL of every bank: slow inserts and FULL results
    foreach (filled[idx]) filled[idx] = 1'b0;
    left = NUM_BANKS;
    while (left != 0) begin
      bank = $urandom_range(NUM_BANKS - 1);
      if (filled[bank]) continue;
      searched = search_starts;
      insert(bank, random_key(), PRIO_W'($urandom()), status);
      if (status == ST_FULL) begin
        full_times.push_back(last_cycles);
        filled[bank] = 1'b1;
        left--;
      end else if (search_starts != searched) begin
        near_times.push_back(last_cycles);
      end
    end
    report_times("insert_load searched inserts above 85%", near_times);
    report_kicks("insert_load above 85%", 1'b0);
    report_times("insert_load FULL results", full_times);
    foreach (full_times[idx]) begin
      check(full_times[idx] < CMD_FIFO * INSERT_INTERVAL, $sformatf(
            "a FULL result took %0d cycles, longer than %0d inserts' interval", full_times[idx],
            CMD_FIFO));
    end
    two_of_three = 1'b0;
    sweep_live();
  endtask

  // FULL completion times of a bank filled to its first FULL. Every FULL must
  // complete within INSERT_BOUND cycles of its start, first under keys on two
  // cycles of three and then under keys on 66% of the cycles at random.
  // Inserts that still find room stay, so the bank keeps filling until each
  // pattern has its number of FULL results.
  task automatic test_full_time();
    inv_status_e     status;
    int unsigned     samples;
    int unsigned     occupancy;
    int unsigned     inserted;
    longint unsigned times     [2][$];
    string           pattern   [2];

    if (!$value$plusargs("samples=%d", samples)) begin
      samples = 200;
    end
    pattern[0] = "keys on two cycles of three";
    pattern[1] = "random keys";
    set_profile(0, random_profile(1'b0), status);

    // fill bank 0 with random keys to its first FULL
    key_load = 33;
    do begin
      insert(0, random_key(), PRIO_W'($urandom()), status);
    end while (status != ST_FULL);
    occupancy = model.count(0);
    $display("full_time: first FULL at %0d of %0d entries", occupancy, BANK_ENTRIES);
    report_kicks("full_time fill", 1'b0);

    for (int mode = 0; mode < 2; mode++) begin
      two_of_three = (mode == 0);
      key_load     = 66;
      inserted     = 0;
      while ((times[mode].size() < samples) && (inserted < 4 * samples)) begin
        insert(0, random_key(), PRIO_W'($urandom()), status);
        if (status == ST_FULL) begin
          times[mode].push_back(last_cycles);
          check(last_cycles <= INSERT_BOUND, $sformatf(
                "FULL under %s took %0d cycles, more than %0d", pattern[mode], last_cycles,
                INSERT_BOUND));
        end else begin
          check(status == ST_OK, $sformatf("insert into a full bank: %s", status.name()));
          inserted++;
        end
      end
      report_times($sformatf("full_time FULL results, %s", pattern[mode]), times[mode]);
      report_kicks($sformatf("full_time full bank, %s", pattern[mode]), 1'b0);
      $display("full_time: %0d inserts found room under %s, bank at %0d entries", inserted,
               pattern[mode], model.count(0));
      check(times[mode].size() == samples, $sformatf(
            "%0d FULL results under %s, expected %0d", times[mode].size(), pattern[mode],
            samples));
    end
    two_of_three = 1'b0;
    sweep_live();
  endtask

  // a row of one half that is not in the list yet
  function automatic int unsigned fresh_row(ref int unsigned taken[$]);
    int unsigned row;
    do begin
      row = random_row();
    end while (row inside {taken});
    taken.push_back(row);
    return row;
  endfunction

  task automatic test_relocate_hit();
    inv_status_e status;
    inv_key_t    target;
    int unsigned used_a [$];
    int unsigned used_b [$];
    int unsigned row_a;
    int unsigned row_b;
    int unsigned row_c;
    int unsigned row_f;
    int unsigned row_g;

    set_profile(0, full_profile(), status);

    // one move: eight keys of pair (a, b) push the key of pair (a, c) to c
    row_a      = fresh_row(used_a);
    row_b      = fresh_row(used_b);
    row_c      = fresh_row(used_b);
    target     = key_at(0, row_a, row_c);
    watch_rule = RULE_ID_W'((next_rule + 1) % RULE_IDS);
    watch_on   = 1'b1;
    watch_places.delete();
    expect_insert(0, target, ST_OK);
    fixed_keys.push_back(target);
    fixed_mode = 1'b1;
    idle(20);
    for (int idx = 0; idx < 2 * WAYS; idx++) begin
      expect_insert(0, key_at(0, row_a, row_b), ST_OK);
    end
    idle(20);
    check(watch_places.num() >= 2, $sformatf(
          "one-move target written at %0d places", watch_places.num()));

    // three moves: f is filled from pair (f, g), then c from pair (f, c), then
    // a and b, so the last key's path runs a, c, f, g
    row_a      = fresh_row(used_a);
    row_f      = fresh_row(used_a);
    row_b      = fresh_row(used_b);
    row_c      = fresh_row(used_b);
    row_g      = fresh_row(used_b);
    target     = key_at(0, row_a, row_c);
    watch_rule = RULE_ID_W'((next_rule + 1) % RULE_IDS);
    watch_places.delete();
    expect_insert(0, target, ST_OK);
    fixed_keys.push_back(target);
    for (int idx = 0; idx < WAYS; idx++) begin
      expect_insert(0, key_at(0, row_f, row_g), ST_OK);
    end
    for (int idx = 0; idx < WAYS; idx++) begin
      expect_insert(0, key_at(0, row_f, row_c), ST_OK);
    end
    for (int idx = 0; idx < 2 * WAYS; idx++) begin
      expect_insert(0, key_at(0, row_a, row_b), ST_OK);
    end
    idle(20);
    check(watch_places.num() >= 2, $sformatf(
          "three-move target written at %0d places", watch_places.num()));
    watch_on   = 1'b0;
    fixed_mode = 1'b0;
    sweep_live();
  endtask


  // ===========================================================================
  // Address prefixes of 0, 1, 64, 96, 127 and 128 bits
  // ===========================================================================
  // The expectations follow from the prefix rule alone: a key that differs
  // from a rule's key only after the prefix hits it, and one that differs in
  // the last prefix bit does not. The model must agree, and the key stream
  // checks the hits of the banks against the model.
  function automatic inv_key_t flip_lead(input inv_key_t value, input bit dst,
                                         input int unsigned lead);
    inv_key_t flipped;
    flipped = value;
    if (dst) begin
      flipped.ip_dst[IP_ADDR_W-1-lead] = !value.ip_dst[IP_ADDR_W-1-lead];
    end else begin
      flipped.ip_src[IP_ADDR_W-1-lead] = !value.ip_src[IP_ADDR_W-1-lead];
    end
    return flipped;
  endfunction

  task automatic expect_prefix_hit(input int bank, input inv_key_t value, input bit want,
                                   input string what);
    check(model.lookup(bank, value).hit == want, $sformatf(
          "bank %0d prefixes %0d/%0d: model %s %s", bank, model.profile[bank].src_prefix,
          model.profile[bank].dst_prefix, want ? "misses" : "hits", what));
    sweep_keys.push_back(value);
  endtask

  task automatic test_prefix_lengths();
    inv_status_e  status;
    inv_profile_t prof;
    inv_key_t     base;
    int unsigned  prefix;
    string        side;

    for (int round = 0; round < $size(PREFIX_CASES); round++) begin
      for (int bank = 0; bank < 2; bank++) begin
        while (live_keys[bank].size() != 0) begin
          delete_key(bank, live_keys[bank][0], status);
          check(status == ST_OK, "delete before a profile change");
        end
        prof                       = '0;
        prof.field_en[FLD_IN_PORT] = 1'b1;
        prof.field_en[FLD_IP_SRC]  = 1'b1;
        prof.field_en[FLD_IP_DST]  = 1'b1;
        prof.src_prefix            = 8'(PREFIX_CASES[(round+bank)%$size(PREFIX_CASES)]);
        prof.dst_prefix            = 8'(PREFIX_CASES[(round+2+bank)%$size(PREFIX_CASES)]);
        prof.seed                  = $urandom();
        set_profile(bank, prof, status);
        check(status == ST_OK, $sformatf("profile with prefixes %0d and %0d", prof.src_prefix,
                                         prof.dst_prefix));
      end
      idle(LOOKUP_STAGE + 2);

      for (int bank = 0; bank < 2; bank++) begin
        base = random_key();
        expect_insert(bank, base, ST_OK);
        for (int dst = 0; dst < 2; dst++) begin
          prefix = dst ? model.profile[bank].dst_prefix : model.profile[bank].src_prefix;
          side   = dst ? "ip_dst" : "ip_src";
          if (prefix < IP_ADDR_W) begin
            // first bit after the prefix, and every bit after it
            expect_prefix_hit(bank, flip_lead(base, dst[0], prefix), 1'b1,
                              $sformatf("%s bit %0d after the prefix", side, prefix));
            expect_prefix_hit(bank, flip_lead(base, dst[0], IP_ADDR_W - 1), 1'b1,
                              $sformatf("%s last address bit", side));
            expect_insert(bank, flip_lead(base, dst[0], prefix), ST_EXISTS);
          end
          if (prefix > 0) begin
            // last and first bit of the prefix
            expect_prefix_hit(bank, flip_lead(base, dst[0], prefix - 1), 1'b0,
                              $sformatf("%s last prefix bit", side));
            expect_prefix_hit(bank, flip_lead(base, dst[0], 0), 1'b0,
                              $sformatf("%s first address bit", side));
            expect_insert(bank, flip_lead(base, dst[0], prefix - 1), ST_OK);
          end
        end
      end
      while (sweep_keys.size() != 0) begin
        @(posedge clk);
      end
      idle(EXACT_LAT + 2);
    end
    sweep_live();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int unsigned seed;
    model          = new(NUM_BANKS, BANK_ENTRIES, TCAM_ENTRIES);
    cycle          = 0;
    checks         = 0;
    errors         = 0;
    next_rule      = 0;
    key_load       = 66;
    two_of_three   = 1'b0;
    search_starts  = 0;
    fixed_mode     = 1'b0;
    cur_active     = 1'b0;
    watch_on       = 1'b0;
    resp_max_delay = 6;
    audit_count    = 0;
    reset_count    = 0;
    stage_checks   = 0;
    profile_cycle  = 0;
    search_moves   = -1;
    foreach (kick_total[moves]) begin
      kick_inserts[moves] = 0;
      kick_total[moves]   = 0;
    end
    kick_worst       = 0;
    kick_total_worst = 0;
    if (!$value$plusargs("audit=%d", audit_every)) begin
      audit_every = (BANK_ENTRIES <= 2048) ? 1 : 64;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random_ops";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", max_cycles)) begin
      max_cycles = 2000000;
    end
    void'($urandom(seed));
    next_rule = $urandom_range(RULE_IDS - 1);
    foreach (table_writes[bank]) begin
      table_writes[bank] = 0;
      table_reads[bank]  = 0;
    end

    stop_ops = 1'b0;
    aborted  = 1'b0;
    reset_dut();
    wait (ready);
    @(posedge clk);

    // a test name may carry a suffix, as in random_ops_seed2
    test_base = "";
    foreach (TEST_NAMES[idx]) begin
      if ((test_name.len() >= TEST_NAMES[idx].len()) && (test_name.substr(
              0, TEST_NAMES[idx].len() - 1
          ) == TEST_NAMES[idx])) begin
        test_base = TEST_NAMES[idx];
      end
    end
    unique case (test_base)
      "random_ops":           test_random_ops();
      "insert_exists":        test_insert_exists();
      "insert_full":          test_insert_full();
      "stash_full_kick_fail": test_stash_full_kick_fail();
      "table_fill":           test_table_fill();
      "relocate_hit":         test_relocate_hit();
      "reset_mid":            test_reset_mid();
      "kick_churn":           test_kick_churn();
      "insert_load":          test_insert_load();
      "full_time":            test_full_time();
      "prefix_lengths":       test_prefix_lengths();
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase

    idle(EXACT_LAT + 4);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      audit(bank);
    end
    foreach (status_count[status]) begin
      $display("status %s: %0d, longest %0d cycles", status.name(), status_count[status],
               longest[status]);
    end
    report_kicks("whole test", 1'b1);
    $display("cycles %0d, lookup stage %0d checked on %0d keys, hits checked at %0d cycles", cycle,
             LOOKUP_STAGE, stage_checks, EXACT_LAT);
    if (errors == 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
