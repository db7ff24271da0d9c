// =============================================================================
// tb_fce_nic_spec.svh : tests of the specification trace
// =============================================================================

// =============================================================================
// command_errors
// =============================================================================
// counters of a rule read with the ports idle
task automatic read_counts(input int unsigned rule_id, output longint unsigned packets,
                           output longint unsigned bytes);
  inv_cmd_rec rec;
  stats_read(rule_id, 1'b0, rec);
  check(rec.status == ST_OK, $sformatf("STATS_READ of rule %0d: %s", rule_id, rec.status.name()));
  packets = rec.data0;
  bytes   = rec.data1;
endtask

task automatic send_flow(input int unsigned port, input inv_frame_spec_t spec,
                         input int unsigned count);
  for (int idx = 0; idx < int'(count); idx++) begin
    inv_frame_spec_t frame_spec;
    frame_spec = spec;
    frame_spec.length = 60 + int'(rng.below(100));
    send_frame(make_frame(port, frame_spec));
  end
endtask

// 1 when the bank masks the key to the masked value of one of the others
function automatic bit masked_clash(int bank, inv_key_t key, inv_key_t others[$]);
  inv_key_t masked;
  masked = model.masked_key(bank, key, model.version);
  foreach (others[idx]) begin
    if (model.masked_key(bank, others[idx], model.version) == masked) return 1'b1;
  end
  return 1'b0;
endfunction

// noise in every staging field the opcode does not use
function automatic inv_cmd_t mix_unused(input inv_cmd_t cmd, input inv_cmd_t noise);
  /* verilator no_inline_task */
  inv_cmd_t used;
  used = '0;
  used.opcode = inv_opcode_e'('1);
  used.tag = '1;
  case (cmd.opcode)
    CMD_EXACT_INSERT: begin
      used.bank    = '1;
      used.key     = '1;
      used.rule_id = '1;
      used.prio    = '1;
      used.timeout = '1;
      used.action  = '1;
    end
    CMD_EXACT_DELETE: begin
      used.bank = '1;
      used.key  = '1;
    end
    CMD_EXACT_MODIFY: begin
      used.bank    = '1;
      used.key     = '1;
      used.prio    = '1;
      used.timeout = '1;
      used.action  = '1;
    end
    CMD_TCAM_WRITE: begin
      used.slot        = '1;
      used.key         = '1;
      used.mask        = '1;
      used.rule_id     = '1;
      used.prio        = '1;
      used.timeout     = '1;
      used.action      = '1;
      used.retire_en   = '1;
      used.retire_slot = '1;
    end
    CMD_TCAM_MODIFY: begin
      used.slot    = '1;
      used.prio    = '1;
      used.timeout = '1;
      used.action  = '1;
    end
    CMD_TCAM_DELETE: used.slot = '1;
    CMD_PROFILE_SET: begin
      used.bank    = '1;
      used.profile = '1;
    end
    CMD_STATS_READ: begin
      used.rule_id = '1;
      used.clear   = '1;
    end
    default: ;
  endcase
  return inv_cmd_t'((cmd & used) | (noise & ~used));
endfunction

// random bits in every staging field the opcode does not use
function automatic inv_cmd_t fill_unused(input inv_cmd_t cmd);
  logic [4*KEY_W-1:0] bits;
  bits = {rng.wide(), rng.wide(), rng.wide(), rng.wide()};
  return mix_unused(cmd, inv_cmd_t'(bits[$bits(inv_cmd_t)-1:0]));
endfunction

// a command with noise in its unused fields, which must not change its status
task automatic expect_filled(input inv_cmd_t cmd, input inv_status_e status, input string what);
  u_host.expect_status(fill_unused(cmd), status, what, 1'b1);
endtask

task automatic test_command_errors();
  flow_t exact_flow;
  flow_t tcam_flow;
  flow_t probe_flow;
  inv_frame_spec_t fresh;
  inv_action_t reserved;
  inv_cmd_t cmd;
  inv_cmd_rec rec;
  longint unsigned packets_before[2];
  longint unsigned bytes_before[2];
  longint unsigned packets_after[2];
  longint unsigned bytes_after[2];
  int unsigned free_slot;
  int unsigned probe_slot;
  int unsigned rejected;
  bit wide_bank;
  bit wide_slot;
  inv_frame_spec_t victim;
  int unsigned victim_rule;
  int unsigned kept_hits;
  int unsigned victim_hits;
  start_up();
  setup_profiles();
  // bank and slot numbers past the build exist only below the field limits
  wide_bank = NUM_BANKS < 8;
  wide_slot = TCAM_ENTRIES < 2048;

  // one exact and one ternary rule, both hit
  add_flow_rule(random_flow(0), 0, forward_to(3), 100, exact_flow);
  add_flow_rule(random_flow(0), -1, forward_to(4), 90, tcam_flow);
  u_host.wait_all(10000);
  flow_pool.push_back(exact_flow);
  flow_pool.push_back(tcam_flow);
  check(exact_flow.rec.status == ST_OK && tcam_flow.rec.status == ST_OK,
        "rules of the error test not installed");
  send_flow(0, exact_flow.spec, 8);
  send_flow(1, tcam_flow.spec, 8);
  settle();
  read_counts(exact_flow.rule_id, packets_before[0], bytes_before[0]);
  read_counts(tcam_flow.rule_id, packets_before[1], bytes_before[1]);
  check(packets_before[0] == 8 && packets_before[1] == 8, $sformatf(
        "rules counted %0d and %0d packets, 8 each sent", packets_before[0], packets_before[1]));

  reserved = forward_to(6);
  reserved.kind = inv_act_kind_e'(2'd3);

  // The refused commands need a key that bank 0 does not hold.
  rejected = 0;
  fresh = random_flow(0);
  while (masked_clash(0, key_of(fresh, 0), '{key_of(exact_flow.spec, 0)})) begin
    fresh = random_flow(0);
    rejected++;
  end
  free_slot = alloc_slot();
  probe_slot = alloc_slot();

  // exact commands
  cmd = blank_cmd(CMD_EXACT_INSERT);
  cmd.bank = 0;
  cmd.key = key_of(exact_flow.spec, 0);
  cmd.rule_id = RULE_ID_W'(tcam_flow.rule_id);
  cmd.prio = 900;
  cmd.action = forward_to(7);
  expect_filled(cmd, ST_EXISTS, "EXACT_INSERT of a present key");
  cmd.action = reserved;
  expect_filled(cmd, ST_BAD_ARG, "EXACT_INSERT of a present key with action kind 3");
  cmd.key = key_of(fresh, 0);
  cmd.rule_id = RULE_ID_W'(exact_flow.rule_id);
  expect_filled(cmd, ST_BAD_ARG, "EXACT_INSERT with action kind 3");
  cmd.action = forward_to(7);
  cmd.rule_id = RULE_ID_W'(RULE_IDS);
  expect_filled(cmd, ST_BAD_ARG, "EXACT_INSERT with rule ID RULE_IDS");
  cmd.rule_id = '1;
  expect_filled(cmd, ST_BAD_ARG, "EXACT_INSERT with the largest rule ID field");
  if (wide_bank) begin
    cmd.rule_id = RULE_ID_W'(exact_flow.rule_id);
    cmd.bank = BANK_W'(NUM_BANKS);
    expect_filled(cmd, ST_BAD_ARG, "EXACT_INSERT into bank NUM_BANKS");
  end

  cmd = blank_cmd(CMD_EXACT_MODIFY);
  cmd.bank = 0;
  cmd.key = key_of(exact_flow.spec, 0);
  cmd.prio = 900;
  cmd.action = reserved;
  expect_filled(cmd, ST_BAD_ARG, "EXACT_MODIFY with action kind 3");
  cmd.key = key_of(fresh, 0);
  expect_filled(cmd, ST_BAD_ARG, "EXACT_MODIFY of an absent key with action kind 3");
  cmd.action = forward_to(7);
  expect_filled(cmd, ST_NOT_FOUND, "EXACT_MODIFY of an absent key");
  if (wide_bank) begin
    cmd.key = key_of(exact_flow.spec, 0);
    cmd.bank = BANK_W'(NUM_BANKS);
    expect_filled(cmd, ST_BAD_ARG, "EXACT_MODIFY in bank NUM_BANKS");
  end

  cmd = blank_cmd(CMD_EXACT_DELETE);
  cmd.bank = 0;
  cmd.key = key_of(fresh, 0);
  expect_filled(cmd, ST_NOT_FOUND, "EXACT_DELETE of an absent key");
  if (wide_bank) begin
    cmd.key = key_of(exact_flow.spec, 0);
    cmd.bank = BANK_W'(NUM_BANKS);
    expect_filled(cmd, ST_BAD_ARG, "EXACT_DELETE in bank NUM_BANKS");
  end

  // ternary commands
  cmd = blank_cmd(CMD_TCAM_WRITE);
  cmd.slot = TSLOT_W'(tcam_flow.slot);
  cmd.key = key_of(fresh, 0);
  cmd.mask = full_mask();
  cmd.rule_id = RULE_ID_W'(exact_flow.rule_id);
  cmd.prio = 900;
  cmd.action = forward_to(7);
  expect_filled(cmd, ST_BUSY, "TCAM_WRITE to a valid slot");
  cmd.action = reserved;
  expect_filled(cmd, ST_BAD_ARG, "TCAM_WRITE to a valid slot with action kind 3");
  cmd.slot = TSLOT_W'(free_slot);
  expect_filled(cmd, ST_BAD_ARG, "TCAM_WRITE with action kind 3");
  cmd.action = forward_to(7);
  cmd.retire_en = 1'b1;
  cmd.retire_slot = TSLOT_W'(free_slot);
  expect_filled(cmd, ST_BAD_ARG, "TCAM_WRITE retiring its own slot");
  cmd.retire_slot = TSLOT_W'(tcam_flow.slot);
  cmd.rule_id = RULE_ID_W'(RULE_IDS);
  expect_filled(cmd, ST_BAD_ARG, "TCAM_WRITE with rule ID RULE_IDS and a retire");
  if (wide_slot) begin
    cmd.rule_id = RULE_ID_W'(exact_flow.rule_id);
    cmd.retire_slot = TSLOT_W'(TCAM_ENTRIES);
    expect_filled(cmd, ST_BAD_ARG, "TCAM_WRITE retiring slot TCAM_ENTRIES");
    cmd.retire_en = 1'b0;
    cmd.slot = TSLOT_W'(TCAM_ENTRIES);
    expect_filled(cmd, ST_BAD_ARG, "TCAM_WRITE to slot TCAM_ENTRIES");
  end

  cmd = blank_cmd(CMD_TCAM_MODIFY);
  cmd.slot = TSLOT_W'(tcam_flow.slot);
  cmd.prio = 900;
  cmd.action = reserved;
  expect_filled(cmd, ST_BAD_ARG, "TCAM_MODIFY with action kind 3");
  cmd.slot = TSLOT_W'(free_slot);
  cmd.action = forward_to(7);
  expect_filled(cmd, ST_NOT_FOUND, "TCAM_MODIFY of an invalid slot");
  if (wide_slot) begin
    cmd.slot = TSLOT_W'(TCAM_ENTRIES);
    expect_filled(cmd, ST_BAD_ARG, "TCAM_MODIFY of slot TCAM_ENTRIES");
  end
  cmd = blank_cmd(CMD_TCAM_DELETE);
  cmd.slot = TSLOT_W'(free_slot);
  expect_filled(cmd, ST_NOT_FOUND, "TCAM_DELETE of an invalid slot");
  if (wide_slot) begin
    cmd.slot = TSLOT_W'(TCAM_ENTRIES);
    expect_filled(cmd, ST_BAD_ARG, "TCAM_DELETE of slot TCAM_ENTRIES");
  end

  // profiles: bank 0 holds a rule, bank 1 is empty
  cmd = blank_cmd(CMD_PROFILE_SET);
  cmd.bank = 0;
  cmd.profile = standard_profile(1);
  expect_filled(cmd, ST_BUSY, "PROFILE_SET of a bank holding an entry");
  cmd.profile.src_prefix = 8'd129;
  expect_filled(cmd, ST_BAD_ARG, "PROFILE_SET of a bank holding an entry, prefix 129");
  cmd.bank = 1;
  cmd.profile = standard_profile(1);
  cmd.profile.field_en = '1;
  cmd.profile.dst_prefix = 8'd255;
  expect_filled(cmd, ST_BAD_ARG, "PROFILE_SET with prefix 255");
  if (wide_bank) begin
    cmd.bank = BANK_W'(NUM_BANKS);
    cmd.profile = standard_profile(1);
    expect_filled(cmd, ST_BAD_ARG, "PROFILE_SET of bank NUM_BANKS");
  end

  // reads and opcodes without a command
  cmd = blank_cmd(CMD_STATS_READ);
  cmd.rule_id = RULE_ID_W'(RULE_IDS);
  cmd.clear = 1'b1;
  expect_filled(cmd, ST_BAD_ARG, "STATS_READ of rule ID RULE_IDS");
  cmd = blank_cmd(CMD_NOP);
  cmd.rule_id = RULE_ID_W'(exact_flow.rule_id);
  cmd.clear = 1'b1;
  expect_filled(cmd, ST_BAD_ARG, "NOP");
  for (int opcode = 9; opcode < 16; opcode++) begin
    cmd = blank_cmd(inv_opcode_e'(opcode));
    cmd.bank = 0;
    cmd.key = key_of(exact_flow.spec, 0);
    cmd.slot = TSLOT_W'(tcam_flow.slot);
    cmd.rule_id = RULE_ID_W'(exact_flow.rule_id);
    cmd.clear = 1'b1;
    expect_filled(cmd, ST_BAD_ARG, $sformatf("opcode %0d", opcode));
  end

  // nothing changed: counters kept, refused keys and slots absent
  read_counts(exact_flow.rule_id, packets_after[0], bytes_after[0]);
  read_counts(tcam_flow.rule_id, packets_after[1], bytes_after[1]);
  for (int idx = 0; idx < 2; idx++) begin
    check(packets_after[idx] == packets_before[idx] && bytes_after[idx] == bytes_before[idx],
          $sformatf("rule %0d counters %0d and %0d after refused commands, %0d and %0d before",
                    (idx == 0) ? exact_flow.rule_id : tcam_flow.rule_id, packets_after[idx],
                    bytes_after[idx], packets_before[idx], bytes_before[idx]));
  end
  send_flow(0, exact_flow.spec, 6);
  send_flow(1, tcam_flow.spec, 6);
  send_flow(0, fresh, 4);
  send_flow(1, fresh, 4);
  settle();

  // The profile of bank 1 is still its own, and the refused slot is free.
  // Random flows share a /24 one time in 16, so the probe flow is drawn
  // again until its rule takes none of the other flows' frames.
  probe_flow.spec = random_flow(0);
  while (masked_clash(1, key_of(probe_flow.spec, 0), '{
      key_of(exact_flow.spec, 0), key_of(tcam_flow.spec, 1), key_of(fresh, 0), key_of(fresh, 1)
  })) begin
    probe_flow.spec = random_flow(0);
    rejected++;
  end
  note($sformatf("%0d flow draws rejected for a masked key shared with another flow", rejected));
  exact_insert(1, key_of(probe_flow.spec, 0), alloc_rule(), 200, forward_to(8), 0, rec);
  u_host.wait_done(rec, 5000);
  check(rec.status == ST_OK, $sformatf("insert into bank 1: %s", rec.status.name()));
  probe_flow.rule_id = rec.cmd.rule_id;
  tcam_write(free_slot, key_of(fresh, 0), full_mask(), alloc_rule(), 70, forward_to(9), 1'b0, 0,
             rec);
  u_host.wait_done(rec, 5000);
  check(rec.status == ST_OK, $sformatf("write of the slot a refused write named: %s",
                                       rec.status.name()));

  // a retire of an invalid slot changes nothing and the write succeeds
  tcam_write(probe_slot, key_of(random_flow(0), 0), full_mask(), alloc_rule(), 60, forward_to(10),
             1'b1, alloc_slot(), rec);
  u_host.wait_done(rec, 5000);
  check(rec.status == ST_OK, $sformatf("write retiring an invalid slot: %s", rec.status.name()));

  // bank 1 keeps in_port and the destination /24, so other fields may vary,
  // and its rule is above the others in case one matches a varied frame
  begin
    inv_frame_spec_t spec;
    spec = probe_flow.spec;
    for (int idx = 0; idx < 6; idx++) begin
      spec.l4_src = 16'(rng.next());
      spec.ip_src = rng.next();
      spec.ip_dst[7:0] = 8'(rng.next());
      send_flow(0, spec, 1);
    end
  end
  send_flow(0, exact_flow.spec, 4);
  send_flow(1, tcam_flow.spec, 4);
  send_flow(0, fresh, 4);
  settle();
  check_stats(exact_flow.rule_id);
  check_stats(tcam_flow.rule_id);
  check_stats(probe_flow.rule_id);
  read_counts(probe_flow.rule_id, packets_after[0], bytes_after[0]);
  check(packets_after[0] == 6, $sformatf(
        "bank 1 rule counted %0d packets, 6 frames match its profile", packets_after[0]));

  // a modify changes the action and keeps the counters
  read_counts(exact_flow.rule_id, packets_before[0], bytes_before[0]);
  read_counts(tcam_flow.rule_id, packets_before[1], bytes_before[1]);
  cmd = blank_cmd(CMD_EXACT_MODIFY);
  cmd.bank = 0;
  cmd.key = key_of(exact_flow.spec, 0);
  cmd.prio = 110;
  cmd.action = forward_to(12);
  u_host.run_expect(fill_unused(cmd), ST_OK, rec);
  cmd = blank_cmd(CMD_TCAM_MODIFY);
  cmd.slot = TSLOT_W'(tcam_flow.slot);
  cmd.prio = 95;
  cmd.action = forward_to(13);
  u_host.run_expect(fill_unused(cmd), ST_OK, rec);
  send_flow(0, exact_flow.spec, 5);
  send_flow(1, tcam_flow.spec, 5);
  settle();
  read_counts(exact_flow.rule_id, packets_after[0], bytes_after[0]);
  read_counts(tcam_flow.rule_id, packets_after[1], bytes_after[1]);
  for (int idx = 0; idx < 2; idx++) begin
    check(packets_after[idx] == packets_before[idx] + 5, $sformatf(
          "rule %0d counted %0d packets after its modify and 5 frames, %0d before",
          (idx == 0) ? exact_flow.rule_id : tcam_flow.rule_id, packets_after[idx],
          packets_before[idx]));
  end
  check_stats(exact_flow.rule_id);
  check_stats(tcam_flow.rule_id);

  // A delete that names the exact rule in its unused rule ID, with random
  // priority and action, removes only its own key. The exact rule keeps its
  // action and counts its frames.
  victim = random_flow(0);
  while (model.lookup(key_of(victim, 0), model.version) != null) victim = random_flow(0);
  victim_rule = alloc_rule();
  exact_insert(0, key_of(victim, 0), victim_rule, 120, forward_to(14), 0, rec);
  u_host.wait_done(rec, 5000);
  check(rec.status == ST_OK, $sformatf("insert of the rule to delete: %s", rec.status.name()));
  send_flow(0, victim, 3);
  settle();
  read_counts(exact_flow.rule_id, packets_before[0], bytes_before[0]);
  read_counts(victim_rule, packets_before[1], bytes_before[1]);
  check(packets_before[1] == 3, $sformatf(
        "rule to delete counted %0d packets, 3 sent", packets_before[1]));
  cmd = blank_cmd(CMD_EXACT_DELETE);
  cmd.bank = 0;
  cmd.key = key_of(victim, 0);
  cmd = fill_unused(cmd);
  cmd.rule_id = RULE_ID_W'(exact_flow.rule_id);
  u_host.run_expect(cmd, ST_OK, rec);
  send_flow(0, exact_flow.spec, 5);
  send_flow(0, victim, 5);
  drain();
  kept_hits = 0;
  victim_hits = 0;
  foreach (u_tx0.frames[idx]) begin
    if (u_tx0.frames[idx].tuser == {1'b1, RULE_ID_W'(exact_flow.rule_id)} &&
        u_tx0.frames[idx].tdest == QUEUE_W'(12)) begin
      kept_hits++;
    end
    if (u_tx0.frames[idx].tuser == {1'b1, RULE_ID_W'(victim_rule)}) victim_hits++;
  end
  check(kept_hits == 5 && victim_hits == 0, $sformatf(
        "delete naming rule %0d: %0d of 5 frames on it to queue 12, %0d on the deleted rule",
        exact_flow.rule_id, kept_hits, victim_hits));
  settle();
  read_counts(exact_flow.rule_id, packets_after[0], bytes_after[0]);
  read_counts(victim_rule, packets_after[1], bytes_after[1]);
  check(packets_after[0] == packets_before[0] + 5 && packets_after[1] == packets_before[1],
        $sformatf("after the delete: kept rule %0d packets, %0d before, deleted rule %0d, %0d",
                  packets_after[0], packets_before[0], packets_after[1], packets_before[1]));
endtask

// =============================================================================
// tie_order
// =============================================================================
// Every bank and two ternary slots hold a rule of one priority for the same
// flow. Rules are removed from the expected winner down, and each stage's
// frames must carry the winner's rule ID and queue.
localparam int unsigned TIE_PRIO = 500;
localparam int unsigned TIE_FRAMES = 12;

task automatic tie_stage(input inv_frame_spec_t spec, input int unsigned rule_id,
                         input int unsigned queue, input string what);
  int unsigned seen;
  int unsigned wrong;
  send_flow(0, spec, TIE_FRAMES);
  drain();
  seen  = 0;
  wrong = 0;
  foreach (u_tx0.frames[idx]) begin
    seen++;
    if (u_tx0.frames[idx].tuser != {1'b1, RULE_ID_W'(rule_id)} ||
        u_tx0.frames[idx].tdest != QUEUE_W'(queue)) begin
      if (wrong == 0) begin
        fail($sformatf("%s: tuser %h tdest %0d, rule %0d to queue %0d expected", what,
                       u_tx0.frames[idx].tuser, u_tx0.frames[idx].tdest, rule_id, queue));
      end
      wrong++;
    end
  end
  check(seen == TIE_FRAMES && wrong == 0, $sformatf(
        "%s: %0d of %0d frames out, %0d with another rule", what, seen, TIE_FRAMES, wrong));
  settle();
endtask

task automatic test_tie_order();
  inv_frame_spec_t spec;
  int unsigned bank_rule[8];
  int unsigned slot_high;
  int unsigned slot_low;
  int unsigned rule_high;
  int unsigned rule_low;
  inv_cmd_rec rec;
  inv_cmd_t cmd;
  start_up();
  setup_profiles();
  spec = random_flow(0);

  // Ternary slots first, the higher slot before the lower, then the banks
  // from the highest down. Bank n forwards to queue 40 + n and the slots to
  // queues 50 and 51.
  slot_high = alloc_slot();
  slot_low  = alloc_slot();
  rule_high = alloc_rule();
  rule_low  = alloc_rule();
  tcam_write(slot_high, key_of(spec, 0), full_mask(), rule_high, TIE_PRIO, forward_to(51), 1'b0, 0,
             rec);
  tcam_write(slot_low, key_of(spec, 0), field_mask(fields('{FLD_ETH_TYPE, FLD_IP_DST}), 0, V4_PREFIX + 16),
             rule_low, TIE_PRIO, forward_to(50), 1'b0, 0, rec);
  for (int bank = int'(NUM_BANKS) - 1; bank >= 0; bank--) begin
    bank_rule[bank] = alloc_rule();
    exact_insert(bank, key_of(spec, 0), bank_rule[bank], TIE_PRIO, forward_to(40 + bank), 0, rec);
  end
  u_host.wait_all(20000);

  // banks in order, then the ternary slots
  for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
    tie_stage(spec, bank_rule[bank], 40 + bank, $sformatf("tie with bank %0d lowest", bank));
    cmd = blank_cmd(CMD_EXACT_DELETE);
    cmd.bank = BANK_W'(bank);
    cmd.key = key_of(spec, 0);
    u_host.run_expect(cmd, ST_OK, rec);
  end
  tie_stage(spec, rule_low, 50, "tie of two ternary slots");
  cmd = blank_cmd(CMD_TCAM_DELETE);
  cmd.slot = TSLOT_W'(slot_low);
  u_host.run_expect(cmd, ST_OK, rec);
  tie_stage(spec, rule_high, 51, "one ternary slot left");

  // a higher bank ties with a ternary slot
  bank_rule[NUM_BANKS-1] = alloc_rule();
  exact_insert(NUM_BANKS - 1, key_of(spec, 0), bank_rule[NUM_BANKS-1], TIE_PRIO,
               forward_to(40 + NUM_BANKS - 1), 0, rec);
  u_host.wait_done(rec, 5000);
  tie_stage(spec, bank_rule[NUM_BANKS-1], 40 + NUM_BANKS - 1, "tie of the last bank and a slot");

  // priorities are unsigned: 0x8000 beats 0x7FFF
  cmd = blank_cmd(CMD_EXACT_MODIFY);
  cmd.bank = BANK_W'(NUM_BANKS - 1);
  cmd.key = key_of(spec, 0);
  cmd.prio = 16'h7FFF;
  cmd.action = forward_to(40 + NUM_BANKS - 1);
  u_host.run_expect(cmd, ST_OK, rec);
  cmd = blank_cmd(CMD_TCAM_MODIFY);
  cmd.slot = TSLOT_W'(slot_high);
  cmd.prio = 16'h8000;
  cmd.action = forward_to(51);
  u_host.run_expect(cmd, ST_OK, rec);
  tie_stage(spec, rule_high, 51, "ternary priority 0x8000 over bank priority 0x7FFF");
endtask

// =============================================================================
// event_overflow
// =============================================================================
// More idle rules expire in one pass than the event queue holds. The tick is
// 2 x P, so a pass ends at least P cycles before the next one starts. Two of
// the idle rules are exact. Once every idle rule has reported, a ternary and
// an exact one are modified with timeout 1 and must report again, the other
// exact one is modified to timeout 0 and must not, and an exact rule of
// timeout 0 is modified to timeout 1 and must report.
localparam int unsigned OVERFLOW_EXACT = 2;
localparam int unsigned OVERFLOW_RULES = 20;
localparam int unsigned EVENT_QUEUE = 16;
localparam int unsigned OVERFLOW_POLL = 500;

function automatic int unsigned events_of(int unsigned rule_id);
  int unsigned count;
  count = 0;
  foreach (evt_log[idx]) if (evt_log[idx].entry.rule_id == rule_id) count++;
  return count;
endfunction

task automatic wait_value(input logic [ADDR_W-1:0] addr, input logic [31:0] mask,
                          input logic [31:0] want, input longint deadline,
                          output logic [31:0] value);
  do begin
    repeat (OVERFLOW_POLL) @(posedge clk);
    u_host.reg_read(addr, value);
  end while ((value & mask) != want && cycle <= deadline);
endtask

task automatic test_event_overflow();
  int unsigned idle_ids[OVERFLOW_RULES];
  int unsigned idle_slots[OVERFLOW_RULES];
  int unsigned deleted_id;
  int unsigned deleted_slot;
  inv_key_t exact_keys[OVERFLOW_EXACT + 1];
  int unsigned armed_id;
  inv_cmd_rec rec;
  inv_cmd_t cmd;
  logic [31:0] value;
  longint tick;
  longint bound;
  longint start;
  longint seen_at;
  int unsigned missing;
  start_up();
  setup_profiles();
  tick = 2 * age_pass_bound();
  bound = tick + age_pass_bound() + 2 * OVERFLOW_POLL;

  // idle rules with a timeout of one tick, the ones after the first exact,
  // an exact rule without timeout, and one of three ticks that is deleted
  for (int idx = 0; idx < int'(OVERFLOW_RULES); idx++) begin
    idle_ids[idx] = alloc_rule();
    if (idx >= 1 && idx <= int'(OVERFLOW_EXACT)) begin
      exact_keys[idx-1] = key_of(random_flow(0), 0);
      exact_insert(0, exact_keys[idx-1], idle_ids[idx], 1, forward_to(9), 1, rec);
      u_host.wait_done(rec, 5000);
      check(rec.status == ST_OK, $sformatf("exact idle rule %0d: %s", idle_ids[idx],
                                           rec.status.name()));
    end else begin
      idle_slots[idx] = alloc_slot();
      idle_rule(idle_slots[idx], idle_ids[idx], 1, rec);
    end
  end
  armed_id = alloc_rule();
  exact_keys[OVERFLOW_EXACT] = key_of(random_flow(0), 0);
  exact_insert(0, exact_keys[OVERFLOW_EXACT], armed_id, 1, forward_to(9), 0, rec);
  u_host.wait_done(rec, 5000);
  check(rec.status == ST_OK, $sformatf("exact rule %0d without timeout: %s", armed_id,
                                       rec.status.name()));
  deleted_slot = alloc_slot();
  deleted_id = alloc_rule();
  idle_rule(deleted_slot, deleted_id, 3, rec);
  u_host.reg_write(REG_IRQ_ENABLE, 32'h4);
  u_host.reg_write(REG_AGE_TICK, 32'(tick));
  start = cycle;

  // first pass: the queue fills and the rest are refused
  wait_value(REG_EVT_DROPS, '1, OVERFLOW_RULES - EVENT_QUEUE, start + bound, value);
  seen_at = cycle;
  check(value == OVERFLOW_RULES - EVENT_QUEUE, $sformatf(
        "EVT_DROPS %0d after the first pass, %0d expected", value, OVERFLOW_RULES - EVENT_QUEUE));
  u_host.reg_read(REG_STATUS, value);
  check(value[STATUS_EVT_LEVEL+:5] == EVENT_QUEUE, $sformatf(
        "STATUS %h with the event queue full", value));
  reg_check(REG_ERROR, 32'h2, "ERROR.evt_overflow");
  reg_check(REG_IRQ_STATUS, 32'h6, "IRQ_STATUS with events queued and an overflow");
  check(irq == 1'b1, "irq_o low with ERROR set and the error cause enabled");

  // take the queue, clear the error, delete the rule of three ticks
  poll_events();
  check(evt_log.size() == EVENT_QUEUE, $sformatf("%0d events read, %0d queued", evt_log.size(),
                                                 EVENT_QUEUE));
  cmd = blank_cmd(CMD_TCAM_DELETE);
  cmd.slot = TSLOT_W'(deleted_slot);
  u_host.run_expect(cmd, ST_OK, rec);
  u_host.reg_write(REG_ERROR, 32'h2);
  reg_check(REG_ERROR, 32'h0, "ERROR after its clear");
  repeat (IRQ_DELAY + 1) @(posedge clk);
  check(irq == 1'b0, "irq_o high after the error was cleared");
  check(cycle - seen_at < age_pass_bound(), $sformatf(
        "queue emptied %0d cycles after the overflow was seen, P %0d", cycle - seen_at,
        age_pass_bound()));

  // second pass: the refused rules are offered again
  start = cycle;
  do begin
    repeat (OVERFLOW_POLL) @(posedge clk);
    poll_events();
    missing = 0;
    foreach (idle_ids[idx]) if (events_of(idle_ids[idx]) == 0) missing++;
  end while (missing != 0 && cycle <= start + bound);
  check(missing == 0, $sformatf("%0d refused rules never reported again", missing));
  reg_check(REG_EVT_DROPS, OVERFLOW_RULES - EVENT_QUEUE, "EVT_DROPS after the second pass");
  reg_check(REG_ERROR, 32'h0, "ERROR after the second pass");

  // a modify re-arms a reported rule and sets its timeout
  cmd = blank_cmd(CMD_TCAM_MODIFY);
  cmd.slot = TSLOT_W'(idle_slots[0]);
  cmd.prio = 1;
  cmd.timeout = 1;
  cmd.action = forward_to(9);
  u_host.run_expect(cmd, ST_OK, rec);
  cmd = blank_cmd(CMD_EXACT_MODIFY);
  cmd.bank = 0;
  cmd.key = exact_keys[0];
  cmd.prio = 2;
  cmd.timeout = 1;
  cmd.action = forward_to(10);
  u_host.run_expect(cmd, ST_OK, rec);
  cmd.key = exact_keys[1];
  cmd.timeout = 0;
  u_host.run_expect(cmd, ST_OK, rec);
  cmd.key = exact_keys[OVERFLOW_EXACT];
  cmd.timeout = 1;
  u_host.run_expect(cmd, ST_OK, rec);
  start = cycle;
  do begin
    repeat (OVERFLOW_POLL) @(posedge clk);
    poll_events();
  end while ((events_of(idle_ids[0]) < 2 || events_of(idle_ids[1]) < 2 ||
              events_of(armed_id) < 1) && cycle <= start + bound);
  check(events_of(idle_ids[0]) == 2, $sformatf(
        "rule %0d after TCAM_MODIFY with timeout 1: reported %0d times, twice expected",
        idle_ids[0], events_of(idle_ids[0])));
  check(events_of(idle_ids[1]) == 2, $sformatf(
        "rule %0d after EXACT_MODIFY with timeout 1: reported %0d times, twice expected",
        idle_ids[1], events_of(idle_ids[1])));
  check(events_of(armed_id) == 1, $sformatf(
        "rule %0d after EXACT_MODIFY from timeout 0 to 1: reported %0d times, once expected",
        armed_id, events_of(armed_id)));

  // one more pass raises nothing
  start = cycle;
  while (cycle <= start + bound) begin
    repeat (OVERFLOW_POLL * 8) @(posedge clk);
    poll_events();
  end
  foreach (idle_ids[idx]) begin
    check(events_of(idle_ids[idx]) == ((idx <= 1) ? 2 : 1), $sformatf(
          "idle rule %0d reported %0d times", idle_ids[idx], events_of(idle_ids[idx])));
  end
  check(events_of(armed_id) == 1, $sformatf("rule %0d modified to timeout 1 reported %0d times",
                                            armed_id, events_of(armed_id)));
  check(events_of(deleted_id) == 0, $sformatf("deleted rule %0d reported %0d times", deleted_id,
                                              events_of(deleted_id)));
  check(evt_log.size() == OVERFLOW_RULES + 3, $sformatf(
        "%0d events in all, %0d expected", evt_log.size(), OVERFLOW_RULES + 3));
  foreach (evt_log[idx]) begin
    check(evt_log[idx].entry.kind == EVT_EXPIRY && evt_log[idx].entry.info == 0, $sformatf(
          "event kind %0d info %h for rule %0d", evt_log[idx].entry.kind, evt_log[idx].entry.info,
          evt_log[idx].entry.rule_id));
  end
  reg_check(REG_EVT_DROPS, OVERFLOW_RULES - EVENT_QUEUE, "EVT_DROPS at the end");
  u_host.reg_write(REG_AGE_TICK, 32'h0);
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);
  settle();
endtask

// =============================================================================
// malformed_edits
// =============================================================================
// The parse corner cases, each with a copy whose TTL byte is 1, hit ternary
// rules on their own keys whose actions rewrite every field and push, pop or
// set the outer tag. Malformed frames may take only their MAC and VLAN edits,
// and only IPv4 frames without header_malformed may expire.
task automatic test_malformed_edits();
  inv_frame list[$];
  inv_frame cases[$];
  inv_action_t actions[3];
  inv_cmd_rec rec;
  int unsigned malformed;
  int unsigned malformed_tagged;
  start_up();
  setup_profiles();
  set_tokens(0, TOKEN_ROOM_PERIOD, 8);
  set_tokens(1, TOKEN_ROOM_PERIOD, 8);

  actions[0] = forward_to(22);
  actions[0].set_eth_src = 1'b1;
  actions[0].set_eth_dst = 1'b1;
  actions[0].set_ip_src = 1'b1;
  actions[0].set_ip_dst = 1'b1;
  actions[0].set_dscp = 1'b1;
  actions[0].set_l4_src = 1'b1;
  actions[0].set_l4_dst = 1'b1;
  actions[0].dec_ttl = 1'b1;
  actions[0].vlan_op = VLAN_PUSH;
  actions[0].vlan_tci = 16'hE123;
  actions[0].eth_src = 48'h0200_1111_2222;
  actions[0].eth_dst = 48'h0200_3333_4444;
  actions[0].ip_src = 32'hC633_6401;
  actions[0].ip_dst = 32'hC633_6402;
  actions[0].dscp = 6'h2A;
  actions[0].l4_src = 16'hBEEF;
  actions[0].l4_dst = 16'h0101;
  actions[1] = actions[0];
  actions[1].kind = ACT_TO_HOST;
  actions[1].queue = 8'd23;
  actions[1].vlan_op = VLAN_POP;
  actions[2] = actions[0];
  actions[2].queue = 8'd24;
  actions[2].vlan_op = VLAN_SET;
  actions[2].vlan_tci = 16'h3A5C;

  // frames and their TTL-of-one copies
  directed_frames(list);
  malformed = 0;
  malformed_tagged = 0;
  foreach (list[idx]) begin
    inv_parse_t parsed;
    inv_frame copy;
    parsed = parse_frame(list[idx].data, list[idx].port);
    if (parsed.key.flags.header_malformed) begin
      malformed++;
      if (parsed.key.flags.vlan_tagged) malformed_tagged++;
    end
    cases.push_back(list[idx]);
    if (parsed.key.eth_type == ETYPE_IPV4 && parsed.l3_offset + 8 < list[idx].data.size()) begin
      copy = raw_frame(list[idx].port, list[idx].data);
      copy.data[parsed.l3_offset+8] = 8'd1;
      copy.data[6] = copy.data[6] ^ 8'h80;
      cases.push_back(copy);
    end
  end
  check(malformed >= 6, $sformatf("%0d malformed frames among the cases", malformed));
  // SET rewrites a tagged frame and leaves an untagged one unchanged
  check(malformed_tagged >= 1 && malformed_tagged < malformed, $sformatf(
        "%0d of %0d malformed frames tagged", malformed_tagged, malformed));

  // each action in a round of its own
  foreach (actions[act]) begin
    int unsigned written;
    written = 0;
    foreach (cases[idx]) begin
      inv_parse_t parsed;
      parsed = parse_frame(cases[idx].data, cases[idx].port);
      if (written < TCAM_ENTRIES) begin
        tcam_write(written, parsed.key, full_mask(), 2000 + written, 10, actions[act], 1'b0, 0,
                   rec);
        written++;
      end
      if (u_host.outstanding.size() > 4) u_host.wait_all(100000);
    end
    u_host.wait_all(100000);
    foreach (cases[idx]) begin
      inv_frame frame;
      frame = raw_frame(cases[idx].port, cases[idx].data);
      frame.gap = 24;
      send_frame(frame);
    end
    settle();
    for (int slot = 0; slot < int'(written); slot++) begin
      inv_cmd_t cmd;
      check_stats(2000 + slot);
      cmd = blank_cmd(CMD_TCAM_DELETE);
      cmd.slot = TSLOT_W'(slot);
      u_host.send(cmd, rec);
      if (u_host.outstanding.size() > 4) u_host.wait_all(100000);
    end
    u_host.wait_all(100000);
  end
  note($sformatf("%0d edit cases, %0d malformed", cases.size(), malformed));
endtask
