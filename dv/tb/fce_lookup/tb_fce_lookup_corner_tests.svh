// =============================================================================
// tb_fce_lookup_corner_tests.svh : directed corner cases of the lookup top
// =============================================================================

// =============================================================================
// tie_order
// =============================================================================
// Offers a key a few times and requires every result to name one rule, or
// a miss for rule_id < 0. The model then checks the same results.
task automatic expect_winner(input inv_key_t value, input int want_rule, input int want_prio,
                             input string what);
  for (int idx = 0; idx < 4; idx++) offer_key(value, 64 + idx);
  drain();
  check(u_keys.results.size() == 4, $sformatf("%s: %0d results for 4 keys", what,
                                               u_keys.results.size()));
  foreach (u_keys.results[idx]) begin
    inv_key_item seen;
    seen = u_keys.results[idx];
    if (want_rule < 0) begin
      check(!seen.hit && seen.rule_id == 0 && seen.prio == 0, $sformatf(
            "%s: hit %0d rule %0d prio %0d, miss expected", what, seen.hit, seen.rule_id,
            seen.prio));
    end else begin
      check(seen.hit && seen.rule_id == RULE_ID_W'(want_rule) && seen.prio == PRIO_W'(want_prio),
            $sformatf("%s: hit %0d rule %0d prio %0d, rule %0d prio %0d expected", what,
                      seen.hit, seen.rule_id, seen.prio, want_rule, want_prio));
    end
  end
  settle();
endtask

task automatic run_ok(input inv_cmd_t cmd, input string what);
  inv_cmd_rec rec;
  u_host.run(cmd, rec);
  check(rec.done && rec.status == ST_OK, $sformatf(
        "%s: %s", what, rec.done ? rec.status.name() : "no completion"));
endtask

task automatic test_tie_order();
  localparam int unsigned TIE_PRIO = 500;
  inv_key_t    value;
  inv_key_t    mask;
  inv_cmd_t    cmd;
  int unsigned bank_rule  [8];
  int unsigned low_slot;
  int unsigned high_slot;
  int unsigned low_rule;
  int unsigned high_rule;
  int unsigned zero_rule;
  start_up();
  watch_reserve(3);

  // every field enabled, so each bank holds the key as given
  for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
    set_profile(bank, '1, 128, 128, 32'h71E0_0000 + bank);
  end
  value = random_key();
  mask = random_mask();
  low_slot = 1;
  high_slot = TCAM_ENTRIES - 1;
  low_rule = alloc_rule();
  high_rule = alloc_rule();
  expect_winner(value, -1, 0, "empty tables");

  // one priority everywhere, written from the last winner to the first
  cmd = blank_cmd(CMD_TCAM_WRITE);
  cmd.slot = TSLOT_W'(high_slot);
  cmd.key = value;
  cmd.mask = mask;
  cmd.rule_id = RULE_ID_W'(high_rule);
  cmd.prio = PRIO_W'(TIE_PRIO);
  cmd.action = forward_action(2);
  run_ok(cmd, "high slot write");
  expect_winner(value, high_rule, TIE_PRIO, "high slot alone");
  cmd.slot = TSLOT_W'(low_slot);
  cmd.mask = full_mask();
  cmd.rule_id = RULE_ID_W'(low_rule);
  cmd.action = forward_action(1);
  run_ok(cmd, "low slot write");
  expect_winner(value, low_rule, TIE_PRIO, "two slots at one priority");
  for (int bank = int'(NUM_BANKS) - 1; bank >= 0; bank--) begin
    bank_rule[bank] = alloc_rule();
    cmd = blank_cmd(CMD_EXACT_INSERT);
    cmd.bank = BANK_W'(bank);
    cmd.key = value;
    cmd.rule_id = RULE_ID_W'(bank_rule[bank]);
    cmd.prio = PRIO_W'(TIE_PRIO);
    cmd.action = forward_action(16 + bank);
    run_ok(cmd, $sformatf("bank %0d insert", bank));
    expect_winner(value, bank_rule[bank], TIE_PRIO, $sformatf(
                  "banks %0d and up and two slots at one priority", bank));
  end

  // removed from the first winner on
  for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
    cmd = blank_cmd(CMD_EXACT_DELETE);
    cmd.bank = BANK_W'(bank);
    cmd.key = value;
    run_ok(cmd, $sformatf("bank %0d delete", bank));
    if (bank + 1 < int'(NUM_BANKS)) begin
      expect_winner(value, bank_rule[bank+1], TIE_PRIO, $sformatf(
                    "banks %0d and up and two slots at one priority", bank + 1));
    end else begin
      expect_winner(value, low_rule, TIE_PRIO, "two slots at one priority, banks empty");
    end
  end
  cmd = blank_cmd(CMD_TCAM_DELETE);
  cmd.slot = TSLOT_W'(low_slot);
  run_ok(cmd, "low slot delete");
  expect_winner(value, high_rule, TIE_PRIO, "high slot after the low slot was deleted");

  // a higher priority beats the tie order, in both directions
  for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
    bank_rule[bank] = alloc_rule();
    cmd = blank_cmd(CMD_EXACT_INSERT);
    cmd.bank = BANK_W'(bank);
    cmd.key = value;
    cmd.rule_id = RULE_ID_W'(bank_rule[bank]);
    cmd.prio = PRIO_W'(100 + bank);
    cmd.action = forward_action(32 + bank);
    run_ok(cmd, $sformatf("bank %0d insert by priority", bank));
  end
  expect_winner(value, high_rule, TIE_PRIO, "slot above banks at rising priorities");
  cmd = blank_cmd(CMD_TCAM_MODIFY);
  cmd.slot = TSLOT_W'(high_slot);
  cmd.prio = PRIO_W'(50);
  cmd.action = forward_action(3);
  run_ok(cmd, "high slot lowered");
  expect_winner(value, bank_rule[NUM_BANKS-1], 100 + NUM_BANKS - 1,
                "banks at rising priorities above the slot");

  // ties made by modifies
  cmd = blank_cmd(CMD_EXACT_MODIFY);
  cmd.bank = BANK_W'(0);
  cmd.key = value;
  cmd.prio = PRIO_W'(100 + NUM_BANKS - 1);
  cmd.action = forward_action(48);
  run_ok(cmd, "bank 0 raised to the tie");
  expect_winner(value, bank_rule[0], 100 + NUM_BANKS - 1, "bank 0 tied with the last bank");
  cmd = blank_cmd(CMD_TCAM_MODIFY);
  cmd.slot = TSLOT_W'(high_slot);
  cmd.prio = PRIO_W'(100 + NUM_BANKS - 1);
  cmd.action = forward_action(4);
  run_ok(cmd, "high slot raised to the tie");
  expect_winner(value, bank_rule[0], 100 + NUM_BANKS - 1, "bank 0 tied with a slot");
  cmd.prio = PRIO_W'(100 + NUM_BANKS);
  run_ok(cmd, "high slot above the banks");
  expect_winner(value, high_rule, 100 + NUM_BANKS, "slot above every bank");

  // priority 0 is a hit like any other
  for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
    cmd = blank_cmd(CMD_EXACT_DELETE);
    cmd.bank = BANK_W'(bank);
    cmd.key = value;
    run_ok(cmd, $sformatf("bank %0d delete", bank));
  end
  cmd = blank_cmd(CMD_TCAM_DELETE);
  cmd.slot = TSLOT_W'(high_slot);
  run_ok(cmd, "high slot delete");
  expect_winner(value, -1, 0, "every rule deleted");
  zero_rule = alloc_rule();
  cmd = blank_cmd(CMD_TCAM_WRITE);
  cmd.slot = TSLOT_W'(0);
  cmd.key = value;
  cmd.mask = full_mask();
  cmd.rule_id = RULE_ID_W'(zero_rule);
  cmd.prio = '0;
  cmd.action = forward_action(5);
  run_ok(cmd, "slot 0 at priority 0");
  expect_winner(value, zero_rule, 0, "slot 0 at priority 0");
  bank_rule[NUM_BANKS-1] = alloc_rule();
  cmd = blank_cmd(CMD_EXACT_INSERT);
  cmd.bank = BANK_W'(NUM_BANKS - 1);
  cmd.key = value;
  cmd.rule_id = RULE_ID_W'(bank_rule[NUM_BANKS-1]);
  cmd.prio = '0;
  cmd.action = forward_action(6);
  run_ok(cmd, "last bank at priority 0");
  expect_winner(value, bank_rule[NUM_BANKS-1], 0, "last bank and slot 0 at priority 0");
  check_stats(zero_rule);
  check_stats(bank_rule[NUM_BANKS-1]);
  check_stats(low_rule);
endtask

// =============================================================================
// bad_args
// =============================================================================
// Every argument check of the command set, each on state that a truncated
// or late check would change. A refused command must change no table,
// action, counter or idle timer.
task automatic refuse(input inv_cmd_t cmd, input string what);
  inv_cmd_rec rec;
  u_host.run(cmd, rec);
  check(rec.done && rec.status == ST_BAD_ARG, $sformatf(
        "%s: %s, BAD_ARG expected", what, rec.done ? rec.status.name() : "no completion"));
endtask

task automatic test_bad_args();
  inv_cmd_t    cmd;
  inv_cmd_rec  rec;
  inv_key_t    exact_key;
  inv_key_t    tcam_key;
  inv_key_t    new_key;
  inv_action_t exact_action;
  inv_action_t tcam_action;
  int unsigned exact_rule;
  int unsigned tcam_rule;
  int unsigned tcam_slot;
  int unsigned free_one;
  int unsigned refusals;
  start_up();
  watch_reserve(3);
  setup_profiles();
  refusals = 0;

  // one exact rule in bank 0 and one ternary rule
  exact_key = random_key();
  exact_key.ip_proto = 8'd81;
  exact_rule = alloc_rule();
  exact_action = random_action();
  exact_cmd(CMD_EXACT_INSERT, 0, exact_key, exact_rule, 300, exact_action, 0, rec);
  tcam_key = random_key();
  tcam_key.ip_proto = 8'd82;
  tcam_rule = alloc_rule();
  tcam_slot = 3;
  free_one = 4;
  tcam_action = random_action();
  tcam_cmd(CMD_TCAM_WRITE, tcam_slot, tcam_key, full_mask(), tcam_rule, 310, tcam_action, 0, 1'b0,
           0, rec);
  u_host.wait_all(20000);
  foreach (u_host.history[idx]) begin
    check(u_host.history[idx].status == ST_OK, $sformatf(
          "install %0d: %s", idx, u_host.history[idx].status.name()));
  end
  for (int idx = 0; idx < 6; idx++) begin
    offer_key(exact_key, 100 + idx);
    offer_key(tcam_key, 200 + idx);
  end
  settle();
  read_exact(exact_rule, 1'b0, "before the refused commands");
  read_exact(tcam_rule, 1'b0, "before the refused commands");
  new_key = random_key();
  new_key.ip_proto = 8'd83;

  // rule ID out of range, also on a present key and an occupied slot
  for (int pick = 0; pick < 2; pick++) begin
    int unsigned rule_id;
    rule_id = (pick == 0) ? RULE_IDS : (1 << RULE_ID_W) - 1;
    cmd = blank_cmd(CMD_EXACT_INSERT);
    cmd.key = new_key;
    cmd.rule_id = RULE_ID_W'(rule_id);
    cmd.prio = 16'd900;
    cmd.action = random_action();
    cmd.timeout = 16'd1;
    refuse(cmd, $sformatf("EXACT_INSERT of rule %0d", rule_id));
    cmd.key = exact_key;
    refuse(cmd, $sformatf("EXACT_INSERT of a present key as rule %0d", rule_id));
    cmd = blank_cmd(CMD_TCAM_WRITE);
    cmd.slot = TSLOT_W'(free_one);
    cmd.key = new_key;
    cmd.mask = full_mask();
    cmd.rule_id = RULE_ID_W'(rule_id);
    cmd.prio = 16'd900;
    cmd.action = random_action();
    cmd.timeout = 16'd1;
    refuse(cmd, $sformatf("TCAM_WRITE of rule %0d", rule_id));
    cmd.slot = TSLOT_W'(tcam_slot);
    refuse(cmd, $sformatf("TCAM_WRITE of rule %0d to a valid slot", rule_id));
    cmd = blank_cmd(CMD_STATS_READ);
    cmd.rule_id = RULE_ID_W'(rule_id);
    cmd.clear = 1'b1;
    refuse(cmd, $sformatf("STATS_READ of rule %0d", rule_id));
    refusals += 5;
  end

  // retire of the written slot itself
  cmd = blank_cmd(CMD_TCAM_WRITE);
  cmd.slot = TSLOT_W'(free_one);
  cmd.key = new_key;
  cmd.mask = full_mask();
  cmd.rule_id = RULE_ID_W'(alloc_rule());
  cmd.prio = 16'd900;
  cmd.action = random_action();
  cmd.timeout = 16'd1;
  cmd.retire_en = 1'b1;
  cmd.retire_slot = TSLOT_W'(free_one);
  refuse(cmd, "TCAM_WRITE retiring its own slot");
  refusals++;

  // banks beyond the build, which alias bank 0 in their low bits
  for (int bank = int'(NUM_BANKS); bank < (1 << BANK_W); bank++) begin
    cmd = blank_cmd(CMD_EXACT_INSERT);
    cmd.bank = BANK_W'(bank);
    cmd.key = new_key;
    cmd.rule_id = RULE_ID_W'(alloc_rule());
    cmd.prio = 16'd900;
    cmd.action = random_action();
    cmd.timeout = 16'd1;
    refuse(cmd, $sformatf("EXACT_INSERT to bank %0d", bank));
    cmd.opcode = CMD_EXACT_MODIFY;
    cmd.key = exact_key;
    refuse(cmd, $sformatf("EXACT_MODIFY in bank %0d", bank));
    cmd.opcode = CMD_EXACT_DELETE;
    refuse(cmd, $sformatf("EXACT_DELETE in bank %0d", bank));
    cmd = blank_cmd(CMD_PROFILE_SET);
    cmd.bank = BANK_W'(bank);
    cmd.profile.field_en = '1;
    cmd.profile.src_prefix = 8'd104;
    cmd.profile.dst_prefix = 8'd104;
    cmd.profile.seed = rng.next();
    refuse(cmd, $sformatf("PROFILE_SET of bank %0d", bank));
    refusals += 4;
  end

  // slots beyond the build, which alias the valid and the free slot
  for (int slot = int'(TCAM_ENTRIES); slot < (1 << TSLOT_W); slot += TCAM_ENTRIES) begin
    cmd = blank_cmd(CMD_TCAM_WRITE);
    cmd.slot = TSLOT_W'(slot + free_one);
    cmd.key = new_key;
    cmd.mask = full_mask();
    cmd.rule_id = RULE_ID_W'(alloc_rule());
    cmd.prio = 16'd900;
    cmd.action = random_action();
    cmd.timeout = 16'd1;
    refuse(cmd, $sformatf("TCAM_WRITE to slot %0d", slot + free_one));
    cmd.slot = TSLOT_W'(free_one);
    cmd.retire_en = 1'b1;
    cmd.retire_slot = TSLOT_W'(slot + tcam_slot);
    refuse(cmd, $sformatf("TCAM_WRITE retiring slot %0d", slot + tcam_slot));
    cmd = blank_cmd(CMD_TCAM_MODIFY);
    cmd.slot = TSLOT_W'(slot + tcam_slot);
    cmd.prio = 16'd900;
    cmd.action = random_action();
    cmd.timeout = 16'd1;
    refuse(cmd, $sformatf("TCAM_MODIFY of slot %0d", slot + tcam_slot));
    cmd.opcode = CMD_TCAM_DELETE;
    refuse(cmd, $sformatf("TCAM_DELETE of slot %0d", slot + tcam_slot));
    refusals += 4;
  end

  // prefixes above 128, on an empty bank and on one holding an entry
  for (int pick = 0; pick < 2; pick++) begin
    for (int bank = 0; bank < 2; bank++) begin
      cmd = blank_cmd(CMD_PROFILE_SET);
      cmd.bank = BANK_W'(bank);
      cmd.profile.field_en = '1;
      cmd.profile.src_prefix = 8'((pick == 0) ? 129 : 104);
      cmd.profile.dst_prefix = 8'((pick == 0) ? 104 : 255);
      cmd.profile.seed = rng.next();
      refuse(cmd, $sformatf("PROFILE_SET of bank %0d with prefixes %0d and %0d", bank,
                            cmd.profile.src_prefix, cmd.profile.dst_prefix));
      refusals++;
    end
  end

  // unused opcodes carrying a full insert
  for (int opcode = 9; opcode < 16; opcode++) begin
    cmd = blank_cmd(inv_opcode_e'(opcode));
    cmd.bank = BANK_W'(1);
    cmd.key = new_key;
    cmd.mask = full_mask();
    cmd.rule_id = RULE_ID_W'(alloc_rule());
    cmd.prio = 16'd900;
    cmd.action = random_action();
    cmd.timeout = 16'd1;
    cmd.slot = TSLOT_W'(free_one);
    cmd.profile.field_en = '1;
    refuse(cmd, $sformatf("opcode %0d", opcode));
    refusals++;
  end
  note($sformatf("%0d refused commands", refusals));

  // the rules hit as before with their counters, and the new key misses
  for (int idx = 0; idx < 8; idx++) begin
    offer_key(exact_key, 300 + idx);
    offer_key(tcam_key, 400 + idx);
    offer_key(new_key, 500 + idx);
  end
  drain();
  foreach (u_keys.results[idx]) begin
    inv_key_item seen;
    seen = u_keys.results[idx];
    case (idx % 3)
      0: check(seen.hit && seen.rule_id == exact_rule && seen.prio == 300 &&
                   seen.action == exact_action, $sformatf(
               "exact rule after the refusals: hit %0d rule %0d prio %0d", seen.hit,
               seen.rule_id, seen.prio));
      1: check(seen.hit && seen.rule_id == tcam_rule && seen.prio == 310 &&
                   seen.action == tcam_action, $sformatf(
               "ternary rule after the refusals: hit %0d rule %0d prio %0d", seen.hit,
               seen.rule_id, seen.prio));
      default: check(!seen.hit, $sformatf("refused key hit rule %0d", seen.rule_id));
    endcase
  end
  settle();
  read_exact(exact_rule, 1'b0, "after the refused commands");
  read_exact(tcam_rule, 1'b0, "after the refused commands");

  // the free slot is free, and bank 1 is empty under its own profile
  tcam_cmd(CMD_TCAM_WRITE, free_one, new_key, full_mask(), alloc_rule(), 20, random_action(), 0,
           1'b0, 0, rec);
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_OK, $sformatf("TCAM_WRITE to the free slot: %s", rec.status.name()));
  exact_cmd(CMD_EXACT_INSERT, 1, new_key, alloc_rule(), 30, random_action(), 0, rec);
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_OK, $sformatf("EXACT_INSERT to bank 1: %s", rec.status.name()));
  for (int idx = 0; idx < 60; idx++) begin
    inv_key_t probe;
    probe = (idx % 2 == 0) ? new_key : exact_key;
    probe[SPEC_RESERVED+rng.below(KEY_W-SPEC_RESERVED)] ^= 1'b1;
    offer_key(probe, 64);
  end
  settle();

  // no idle timer was armed by a refused command
  begin
    inv_evt_t events[$];
    age_one_pass(TCAM_ENTRIES - 1, RULE_IDS - 1, events);
    check(events.size() == 0, $sformatf(
          "%0d expiry events after refused commands, first rule %0d", events.size(),
          (events.size() > 0) ? events[0].rule_id : 0));
  end
endtask

// =============================================================================
// delete_in_flight
// =============================================================================
// Keys of one rule flow while the rule is taken out, by EXACT_DELETE,
// TCAM_DELETE or a TCAM_WRITE that retires its slot. A STATS_READ rung right
// behind the removal must return every hit of the rule, because the removal
// completes after drain. The rule ID then goes at once to a new rule on
// another key, whose counters must start from zero.
task automatic removal_phase(input int unsigned kind);
  string       name;
  inv_key_t    old_key;
  inv_key_t    new_key;
  inv_cmd_t    cmd;
  inv_cmd_rec  removal;
  inv_cmd_rec  first_read;
  inv_cmd_rec  reuse;
  inv_cmd_rec  last_read;
  inv_cmd_rec  rec;
  int unsigned rule_id;
  int unsigned slot;
  bit          second[int unsigned];
  bit          stop;
  longint unsigned old_packets;
  longint unsigned old_bytes;
  longint unsigned new_packets;
  longint unsigned new_bytes;
  name = (kind == 0) ? "EXACT_DELETE" : (kind == 1) ? "TCAM_DELETE" : "TCAM_WRITE with retire";
  rule_id = alloc_rule();
  slot = 8 + kind;
  old_key = random_key();
  old_key.ip_proto = 8'(90 + kind);
  new_key = random_key();
  new_key.ip_proto = 8'(95 + kind);
  if (kind == 0) begin
    exact_cmd(CMD_EXACT_INSERT, 0, old_key, rule_id, 700, random_action(), 0, rec);
  end else begin
    tcam_cmd(CMD_TCAM_WRITE, slot, old_key, full_mask(), rule_id, 700, random_action(), 0, 1'b0,
             0, rec);
  end
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_OK, $sformatf("%s: install: %s", name, rec.status.name()));

  stop = 1'b0;
  fork
    begin
      while (!stop) begin
        if (u_keys.pending.size() < 50) begin
          for (int idx = 0; idx < 50; idx++) begin
            if (rng.chance(50)) begin
              second[next_meta] = 1'b1;
              offer_key(new_key, rng.below(1 << LEN_W));
            end else begin
              offer_key(old_key, rng.below(1 << LEN_W));
            end
          end
        end
        @(posedge clk);
      end
    end
    begin
      while (u_keys.accepted.size() < 300) @(posedge clk);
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
          cmd.slot = TSLOT_W'(slot + 4);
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
      u_host.send(cmd, first_read);
      u_host.wait_done(first_read, 20000);
      check(removal.done && removal.status == ST_OK, $sformatf("%s under keys: %s", name,
            removal.done ? removal.status.name() : "no completion"));

      // the ID reused by the other unit at once
      if (kind == 0) begin
        tcam_cmd(CMD_TCAM_WRITE, slot, new_key, full_mask(), rule_id, 800, random_action(), 0,
                 1'b0, 0, reuse);
      end else begin
        exact_cmd(CMD_EXACT_INSERT, 0, new_key, rule_id, 800, random_action(), 0, reuse);
      end
      u_host.wait_done(reuse, 20000);
      check(reuse.done && reuse.status == ST_OK, $sformatf("%s: reuse of rule %0d: %s", name,
            rule_id, reuse.done ? reuse.status.name() : "no completion"));
      repeat (400) @(posedge clk);
      stop = 1'b1;
    end
  join
  drain();

  // hits of each key, from the results
  old_packets = 0;
  old_bytes = 0;
  new_packets = 0;
  new_bytes = 0;
  foreach (u_keys.results[idx]) begin
    inv_key_item seen;
    inv_key_item sent;
    if (idx >= u_keys.accepted.size()) break;
    seen = u_keys.results[idx];
    sent = u_keys.accepted[idx];
    if (!seen.hit || seen.rule_id != RULE_ID_W'(rule_id)) continue;
    if (second.exists(sent.meta)) begin
      new_packets++;
      new_bytes += sent.length;
    end else begin
      old_packets++;
      old_bytes += sent.length;
    end
  end
  settle();
  check(old_packets != 0 && new_packets != 0, $sformatf(
        "%s: %0d hits before the removal and %0d after the reuse", name, old_packets,
        new_packets));
  check(first_read.done && first_read.status == ST_OK && first_read.data0 == old_packets &&
            first_read.data1 == old_bytes, $sformatf(
        "%s: STATS_READ behind it returned %0d packets %0d bytes, the rule had %0d and %0d",
        name, first_read.data0, first_read.data1, old_packets, old_bytes));
  stats_read(rule_id, 1'b0, last_read);
  check(last_read.status == ST_OK && last_read.data0 == new_packets &&
            last_read.data1 == new_bytes, $sformatf(
        "%s: reused rule %0d read %0d packets %0d bytes, its own hits %0d and %0d", name,
        rule_id, last_read.data0, last_read.data1, new_packets, new_bytes));
  note($sformatf("%s: %0d hits before the removal, %0d after the reuse, removal took %0d cycles",
                 name, old_packets, new_packets, removal.latency()));
endtask

task automatic test_delete_in_flight();
  start_up();
  watch_reserve(3);
  setup_profiles();
  u_host.poll_gap = 1;
  u_keys.offer_always();
  for (int kind = 0; kind < 3; kind++) removal_phase(kind);
endtask

// =============================================================================
// age_rules
// =============================================================================
// Passes run back to back and a control rule with timeout 1, re-armed at
// each report, marks every pass in the event queue. Events leave in visit
// order, so the control events ahead of a rule's event count the passes
// that rule has seen, give or take the place of the two in a pass.
task automatic age_install(input bit ternary, input int unsigned slot, input int unsigned rule_id,
                           input int unsigned timeout, input int unsigned proto,
                           output inv_key_t value, output inv_cmd_rec rec);
  value = random_key();
  value.ip_proto = 8'(proto);
  if (ternary) begin
    tcam_cmd(CMD_TCAM_WRITE, slot, value, full_mask(), rule_id, 100, random_action(), timeout,
             1'b0, 0, rec);
  end else begin
    exact_cmd(CMD_EXACT_INSERT, 0, value, rule_id, 100, random_action(), timeout, rec);
  end
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_OK, $sformatf("rule %0d install: %s", rule_id, rec.status.name()));
endtask

task automatic test_age_rules();
  localparam int unsigned LAST_PASS = 9;
  localparam int unsigned HIT_PASSES = 5;
  inv_key_t    value;
  inv_key_t    hit_key;
  inv_key_t    keep_keys[$];
  inv_cmd_rec  rec;
  inv_cmd_t    control_modify;
  inv_cmd_t    cmd;
  inv_evt_t    events[$];
  longint      seen[$];
  int unsigned control_rule;
  int unsigned early_rule;
  int unsigned late_rule;
  int unsigned hit_rule;
  int unsigned modify_rule;
  int unsigned gone_rules[$];
  int unsigned passes;
  int unsigned passes_at_stop;
  int          passes_at_modify;
  int unsigned ahead[int unsigned][$];
  int unsigned count[int unsigned];
  bit          hitting;
  longint      start;
  longint      next_hit;
  start_up();
  watch_reserve(3);
  setup_profiles();

  // the control rule between two rules of timeout 3, so one of them comes
  // before it in a pass whatever the scan order
  control_rule = RULE_IDS / 2;
  early_rule = control_rule - 1;
  late_rule = control_rule + 1;
  age_install(1'b1, 0, control_rule, 1, 60, value, rec);
  control_modify = rec.cmd;
  control_modify.opcode = CMD_TCAM_MODIFY;
  age_install(1'b0, 0, early_rule, 3, 61, value, rec);
  keep_keys.push_back(value);
  age_install(1'b0, 0, late_rule, 3, 62, value, rec);
  keep_keys.push_back(value);

  // one rule hit between visits, one to be modified after its report
  hit_rule = alloc_rule();
  age_install(1'b0, 0, hit_rule, 2, 63, hit_key, rec);
  modify_rule = alloc_rule();
  age_install(1'b0, 0, modify_rule, 1, 64, value, rec);
  keep_keys.push_back(value);

  // idle rules taken out before aging starts
  gone_rules.push_back(alloc_rule());
  age_install(1'b0, 0, gone_rules[$], 1, 65, value, rec);
  exact_cmd(CMD_EXACT_DELETE, 0, value, 0, 0, '0, 0, rec);
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_OK, $sformatf("EXACT_DELETE: %s", rec.status.name()));
  gone_rules.push_back(alloc_rule());
  age_install(1'b1, 1, gone_rules[$], 1, 66, value, rec);
  tcam_cmd(CMD_TCAM_DELETE, 1, '0, '0, 0, 0, '0, 0, 1'b0, 0, rec);
  u_host.wait_done(rec, 20000);
  check(rec.status == ST_OK, $sformatf("TCAM_DELETE: %s", rec.status.name()));
  gone_rules.push_back(alloc_rule());
  age_install(1'b1, 2, gone_rules[$], 1, 67, value, rec);
  age_install(1'b1, 3, alloc_rule(), 0, 68, value, rec);
  cmd = rec.cmd;
  cmd.slot = TSLOT_W'(4);
  cmd.rule_id = RULE_ID_W'(alloc_rule());
  cmd.key = ~value;
  cmd.retire_en = 1'b1;
  cmd.retire_slot = TSLOT_W'(2);
  u_host.run(cmd, rec);
  check(rec.status == ST_OK, $sformatf("TCAM_WRITE with retire: %s", rec.status.name()));

  // passes back to back until the control rule has marked LAST_PASS of them
  u_host.reg_write(REG_AGE_TICK, 1);
  passes = 0;
  passes_at_stop = 0;
  passes_at_modify = -1;
  hitting = 1'b1;
  start = cycle;
  next_hit = cycle;
  while (passes < LAST_PASS && cycle - start < (LAST_PASS + 2) * PASS_BOUND) begin
    int unsigned first;
    if (hitting && cycle >= next_hit) begin
      offer_key(hit_key, 64);
      next_hit = cycle + 200;
    end
    repeat (EVENT_POLL) @(posedge clk);
    first = events.size();
    read_events(events, seen);
    for (int idx = first; idx < events.size(); idx++) begin
      int unsigned rule_id;
      rule_id = events[idx].rule_id;
      check(events[idx].kind == EVT_EXPIRY && events[idx].info == 0, $sformatf(
            "event kind %0d info %h for rule %0d", events[idx].kind, events[idx].info, rule_id));
      if (rule_id == control_rule) begin
        passes++;
        u_host.run(control_modify, rec);
        check(rec.status == ST_OK, $sformatf("control rule re-arm: %s", rec.status.name()));
        continue;
      end
      ahead[rule_id].push_back(passes);
      count[rule_id] = count.exists(rule_id) ? count[rule_id] + 1 : 1;
      if (rule_id == modify_rule && count[rule_id] == 1) begin
        exact_cmd(CMD_EXACT_MODIFY, 0, keep_keys[2], 0, 100, random_action(), 2, rec);
        u_host.wait_done(rec, 20000);
        check(rec.status == ST_OK, $sformatf("EXACT_MODIFY: %s", rec.status.name()));
        passes_at_modify = passes;
      end
    end
    if (hitting && passes >= HIT_PASSES) begin
      hitting = 1'b0;
      passes_at_stop = passes;
    end
  end
  u_host.reg_write(REG_AGE_TICK, 0);
  check(passes >= LAST_PASS, $sformatf("%0d passes marked in %0d cycles", passes, cycle - start));
  note($sformatf("%0d passes in %0d cycles, %0d events", passes, cycle - start, events.size()));

  // timeout 3 at the third idle visit
  for (int pick = 0; pick < 2; pick++) begin
    int unsigned rule_id;
    rule_id = (pick == 0) ? early_rule : late_rule;
    check(ahead.exists(rule_id) && ahead[rule_id].size() == 1 &&
              (ahead[rule_id][0] == 2 || ahead[rule_id][0] == 3), $sformatf(
          "rule %0d of timeout 3: %0d events, the first after %0d control events, 2 or 3 expected",
          rule_id, ahead.exists(rule_id) ? ahead[rule_id].size() : 0,
          (ahead.exists(rule_id) && ahead[rule_id].size() != 0) ? ahead[rule_id][0] : 0));
  end

  // the hit rule only once its keys stopped, by its second idle visit
  check(ahead.exists(hit_rule) && ahead[hit_rule].size() == 1 &&
            ahead[hit_rule][0] >= passes_at_stop && ahead[hit_rule][0] <= passes_at_stop + 3,
        $sformatf({"rule %0d of timeout 2 hit until %0d control events: %0d events, the first ",
                   "after %0d control events"}, hit_rule, passes_at_stop,
                  ahead.exists(hit_rule) ? ahead[hit_rule].size() : 0,
                  (ahead.exists(hit_rule) && ahead[hit_rule].size() != 0) ? ahead[hit_rule][0] : 0));

  // reported again after EXACT_MODIFY with timeout 2
  check(passes_at_modify >= 0 && ahead.exists(modify_rule) && ahead[modify_rule].size() == 2 &&
            ahead[modify_rule][1] >= passes_at_modify + 1 &&
            ahead[modify_rule][1] <= passes_at_modify + 3, $sformatf(
        "rule %0d modified after %0d control events: %0d events, the second after %0d",
        modify_rule, passes_at_modify, ahead.exists(modify_rule) ? ahead[modify_rule].size() : 0,
        (ahead.exists(modify_rule) && ahead[modify_rule].size() > 1) ? ahead[modify_rule][1] : 0));

  // deleted and retired rules, and nothing else
  foreach (ahead[rule_id]) begin
    check(rule_id == early_rule || rule_id == late_rule || rule_id == hit_rule ||
              rule_id == modify_rule, $sformatf(
          "%0d events of rule %0d, which was deleted, retired or never armed",
          ahead[rule_id].size(), rule_id));
  end

  // reported rules still hit
  foreach (keep_keys[idx]) for (int copy = 0; copy < 3; copy++) offer_key(keep_keys[idx], 70);
  settle();
endtask
