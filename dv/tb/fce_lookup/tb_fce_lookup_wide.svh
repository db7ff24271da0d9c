// =============================================================================
// tb_fce_lookup_wide.svh : tests of the 512-bit key
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================
// Cycles in which the key port was ready and no key was offered, counted
// while load_watch is set. A test that claims full key load requires none.
bit     load_watch = 1'b0;
longint starved_cycles = 0;
longint loaded_cycles = 0;

always @(posedge clk) begin
  if (load_watch && rst_n) begin
    loaded_cycles++;
    if (key_ready && !key_valid) starved_cycles++;
  end
end

// what each offered key is for, by its metadata
int key_kind[int unsigned];

task automatic offer_kind(input inv_key_t value, input int kind);
  key_kind[next_meta] = kind;
  offer_key(value, 64 + rng.below(1400));
endtask

task automatic model_self_check();
  string faults[$];
  checks += spec_self_check(faults);
  foreach (faults[idx]) fail(faults[idx]);
endtask

// address bit j of ip_src or ip_dst, as a key bit
function automatic int unsigned address_bit(input bit source, input int unsigned position);
  return (source ? 217 : 89) + position;
endfunction

// one exact or ternary rule, its status checked
task automatic wide_exact(input int unsigned bank, input inv_key_t value, input int unsigned rule_id,
                          input int unsigned prio, input inv_status_e status, output inv_cmd_rec rec);
  exact_cmd(CMD_EXACT_INSERT, bank, value, rule_id, prio, forward_action(rule_id % 256), 0, rec);
  u_host.wait_done(rec, 20000);
  check(rec.done && rec.status == status, $sformatf(
        "EXACT_INSERT of rule %0d into bank %0d: %s, %s expected", rule_id, bank,
        rec.done ? rec.status.name() : "no completion", status.name()));
endtask

task automatic wide_ternary(input int unsigned slot, input inv_key_t value, input inv_key_t mask,
                            input int unsigned rule_id, input int unsigned prio);
  inv_cmd_rec rec;
  tcam_cmd(CMD_TCAM_WRITE, slot, value, mask, rule_id, prio, forward_action(rule_id % 256), 0,
           1'b0, 0, rec);
  u_host.wait_done(rec, 20000);
  check(rec.done && rec.status == ST_OK, $sformatf(
        "TCAM_WRITE of rule %0d into slot %0d: %s", rule_id, slot,
        rec.done ? rec.status.name() : "no completion"));
endtask

// results of the keys offered so far, once every one has come out
task automatic wait_results();
  while (!u_keys.idle()) @(posedge clk);
  repeat (RESULT_DELAY + 4) @(posedge clk);
endtask

// first rise of irq_o between a command's doorbell response and the read
// of its completion, with only the cpl cause enabled
function automatic longint posted_after(input inv_cmd_rec rec);
  foreach (irq_rises[idx]) begin
    if (irq_rises[idx] >= rec.response_cycle && irq_rises[idx] <= rec.done_cycle) begin
      return irq_rises[idx];
    end
  end
  return rec.done_cycle;
endfunction

// the result of the key with a given metadata, null when none came
function automatic inv_key_item result_of(input int unsigned meta);
  foreach (u_keys.results[idx]) if (u_keys.results[idx].meta == meta) return u_keys.results[idx];
  return null;
endfunction

// =============================================================================
// wide_line_rate
// =============================================================================
// IPv6-width keys offered in every cycle at the default reservation, rules
// in every bank and in the ternary unit, and inserts, modifies and deletes
// of both kinds while the keys run. Every result is checked against the
// model by the settle at the end.
task automatic test_wide_line_rate();
  int unsigned key_count;
  int unit_of[int unsigned];
  int unsigned unit_hits[int];
  int unsigned operations[string];
  longint worst;
  bit keys_done;
  if (!$value$plusargs("keys=%d", key_count)) key_count = 12000;
  start_up();
  watch_reserve(3);
  setup_profiles();
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_CPL);

  // rules in every bank and in the ternary unit, mostly IPv6
  for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
    for (int idx = 0; idx < 6; idx++) begin
      rule_t rule;
      inv_cmd_rec rec;
      do begin
        rule.key = rng.chance(70) ? stim.random_ipv6_key() : random_key();
      end while (model.exact_find(bank, model.masked_key(bank, rule.key, model.version),
                                  model.version) != null);
      rule.rule_id = alloc_rule();
      rule.unit = bank;
      rule.slot = 0;
      exact_cmd(CMD_EXACT_INSERT, bank, rule.key, rule.rule_id, 1 + rng.below(1000),
                random_action(), 0, rec);
      rule.rec = rec;
      rules.push_back(rule);
      unit_of[rule.rule_id] = bank;
    end
  end
  for (int idx = 0; idx < 10; idx++) begin
    rule_t rule;
    inv_cmd_rec rec;
    rule.key = rng.chance(70) ? stim.random_ipv6_key() : random_key();
    rule.rule_id = alloc_rule();
    rule.unit = -1;
    rule.slot = free_slot();
    tcam_cmd(CMD_TCAM_WRITE, rule.slot, rule.key, random_mask(), rule.rule_id, 1 + rng.below(1000),
             random_action(), 0, 1'b0, 0, rec);
    rule.rec = rec;
    rules.push_back(rule);
    unit_of[rule.rule_id] = NUM_BANKS;
  end
  u_host.wait_all(100000);
  foreach (rules[idx]) begin
    check(rules[idx].rec.status == ST_OK, $sformatf(
          "initial rule %0d: %s", rules[idx].rule_id, rules[idx].rec.status.name()));
  end

  // keys every cycle, commands of every kind under them
  u_keys.offer_always();
  keys_done = 1'b0;
  worst = 0;
  starved_cycles = 0;
  loaded_cycles = 0;
  fork
    begin
      int unsigned sent;
      sent = 0;
      while (sent < key_count) begin
        if (u_keys.pending.size() < 100) begin
          for (int idx = 0; idx < 100; idx++) begin
            inv_key_t value;
            int unsigned pick;
            pick = rng.below(10);
            if (pick < 6) value = rules[rng.below(rules.size())].key;
            else if (pick < 9) value = stim.random_ipv6_key();
            else value = random_key();
            offer_key(value, 64 + rng.below(1400));
          end
          sent += 100;
        end
        @(posedge clk);
        if (key_valid) load_watch = 1'b1;
      end
      load_watch = 1'b0;
      while (!u_keys.idle()) @(posedge clk);
      keys_done = 1'b1;
    end
    begin
      int unsigned round;
      round = 0;
      while (!keys_done) begin
        rule_t rule;
        inv_cmd_t cmd;
        inv_cmd_rec rec;
        int unsigned step;
        bit ternary;
        int targets[$];
        // add, modify and delete in turn, exact and ternary alternately
        step = round % 3;
        ternary = (round / 3) % 2;
        round++;
        foreach (rules[idx]) if ((rules[idx].unit < 0) == ternary) targets.push_back(idx);
        if (step == 0 || targets.size() < 3) begin
          add_rule(ternary ? 100 : 0, 0, rule);
          u_host.wait_done(rule.rec, 20000);
          check_bound(rule.rec, COMMAND_BOUND, "IPv6 keys every cycle:");
          if (rule.rec.status == ST_OK) begin
            rules.push_back(rule);
            unit_of[rule.rule_id] = (rule.unit < 0) ? NUM_BANKS : rule.unit;
            operations[rule.rec.cmd.opcode.name()]++;
          end
        end else begin
          int unsigned target;
          target = targets[rng.below(targets.size())];
          rule = rules[target];
          cmd = rule.rec.cmd;
          if (step == 2) begin
            cmd.opcode = ternary ? CMD_TCAM_DELETE : CMD_EXACT_DELETE;
            rules.delete(target);
          end else begin
            cmd.opcode = ternary ? CMD_TCAM_MODIFY : CMD_EXACT_MODIFY;
            cmd.prio = PRIO_W'(1 + rng.below(1000));
            cmd.action = random_action();
          end
          u_host.run(cmd, rec);
          check_bound(rec, COMMAND_BOUND, "IPv6 keys every cycle:");
          check(rec.status == ST_OK, $sformatf(
                "%s of rule %0d under keys: %s", cmd.opcode.name(), rule.rule_id,
                rec.status.name()));
          operations[cmd.opcode.name()]++;
        end
        repeat (rng.below(100)) @(posedge clk);
      end
    end
  join

  // winners by unit, before the settle takes the results
  foreach (u_keys.results[idx]) begin
    if (u_keys.results[idx].hit && unit_of.exists(u_keys.results[idx].rule_id)) begin
      unit_hits[unit_of[u_keys.results[idx].rule_id]]++;
    end
  end
  check(starved_cycles == 0, $sformatf(
        "key port ready without a key offered in %0d of %0d loaded cycles", starved_cycles,
        loaded_cycles));
  check(watched_cycles > 0 && ready_cycles * 3 >= (watched_cycles - 3) * 2 &&
            ready_cycles * 3 <= (watched_cycles + 3) * 2, $sformatf(
        "key_ready high in %0d of %0d cycles with RESERVE 3", ready_cycles, watched_cycles));
  settle();
  for (int unit = 0; unit <= int'(NUM_BANKS); unit++) begin
    check(unit_hits.exists(unit) && unit_hits[unit] > 0, $sformatf(
          "no key resolved to a rule of %s", (unit == int'(NUM_BANKS)) ? "the ternary unit" :
          $sformatf("bank %0d", unit)));
  end
  foreach (operations[name]) note($sformatf("%s under keys: %0d", name, operations[name]));
  check(operations.exists("CMD_EXACT_INSERT") && operations.exists("CMD_EXACT_DELETE") &&
            operations.exists("CMD_EXACT_MODIFY") && operations.exists("CMD_TCAM_WRITE") &&
            operations.exists("CMD_TCAM_DELETE") && operations.exists("CMD_TCAM_MODIFY"),
        "not every command kind ran under the keys");
  note($sformatf("keys accepted in %0d of %0d cycles", ready_cycles, watched_cycles));
  check_rule_stats();
endtask

// =============================================================================
// wide_prefixes
// =============================================================================
// Every bank keys on in_port and both addresses. Over six phases each bank
// takes every prefix length of the list on each address, and keys that
// differ from an installed key just inside or just outside a prefix must
// miss or hit its rule. Each bank's keys carry their own in_port, so no
// other rule can take them.
localparam int unsigned PREFIX_CASES = 6;

task automatic prefix_probe(input inv_key_t value, input int unsigned bank, input bit hit,
                            ref int unsigned metas[$], ref int unsigned wants[$],
                            ref bit hits[$], input int unsigned rule_id);
  inv_rule rule;
  rule = model.lookup(value, model.version);
  check((rule != null && rule.rule_id == rule_id) == hit, $sformatf(
        "model: prefix probe of bank %0d gives %s, %s expected", bank,
        (rule == null) ? "a miss" : rule.describe(), hit ? "its rule" : "a miss"));
  metas.push_back(next_meta);
  wants.push_back(rule_id);
  hits.push_back(hit);
  offer_key(value, 64);
endtask

task automatic test_wide_prefixes();
  int unsigned lengths[PREFIX_CASES];
  int unsigned metas[$];
  int unsigned wants[$];
  bit hits[$];
  int unsigned probes;
  lengths = '{0, 1, 64, 96, 127, 128};
  probes = 0;
  start_up();
  watch_reserve(3);
  model_self_check();

  // Ternary rules on whole keys. The first must miss every key that
  // differs in one bit. The second has a reserved bit set in its value
  // under a mask of all ones, so no key matches it. The third has the same
  // value with the reserved bits out of its mask.
  begin
    inv_key_t value;
    inv_key_t other;
    inv_key_t mask;
    value = stim.wide_key();
    value.in_port = 16'h0200;
    wide_ternary(0, value, '1, 900, 300);
    other = stim.wide_key();
    other.in_port = 16'h0201;
    other.reserved = 15'(1 << rng.below(15));
    wide_ternary(1, other, '1, 901, 300);
    mask = '1;
    mask.reserved = '0;
    other.in_port = 16'h0202;
    wide_ternary(2, other, mask, 902, 300);
    metas.delete();
    wants.delete();
    hits.delete();
    prefix_probe(value, 0, 1'b1, metas, wants, hits, 900);
    for (int unsigned bit_idx = SPEC_RESERVED; bit_idx < KEY_W; bit_idx++) begin
      inv_key_t probe;
      probe = value;
      probe[bit_idx] = ~probe[bit_idx];
      prefix_probe(probe, 0, 1'b0, metas, wants, hits, 900);
    end
    other.reserved = '0;
    other.in_port = 16'h0201;
    prefix_probe(other, 1, 1'b0, metas, wants, hits, 901);
    other.in_port = 16'h0202;
    prefix_probe(other, 2, 1'b1, metas, wants, hits, 902);
  end

  for (int phase = 0; phase < int'(PREFIX_CASES); phase++) begin
    inv_key_t base[int];
    int unsigned src_len[int];
    int unsigned dst_len[int];
    inv_cmd_rec rec;
    for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
      src_len[bank] = lengths[(phase+bank)%PREFIX_CASES];
      dst_len[bank] = lengths[(phase+2*bank+3)%PREFIX_CASES];
      set_profile(bank, fields('{FLD_IN_PORT, FLD_IP_SRC, FLD_IP_DST}), src_len[bank],
                  dst_len[bank], 32'h9F1E_0000 + 32'(16 * phase + bank));
      base[bank] = stim.wide_key();
      base[bank].in_port = 16'(16'h0100 + bank);
      wide_exact(bank, base[bank], 1000 + 16 * phase + bank, 500, ST_OK, rec);
    end

    for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
      int unsigned rule_id;
      rule_id = 1000 + 16 * phase + bank;
      prefix_probe(base[bank], bank, 1'b1, metas, wants, hits, rule_id);
      for (int source = 0; source < 2; source++) begin
        int unsigned length;
        length = (source == 1) ? src_len[bank] : dst_len[bank];
        if (length > 0) begin
          // the last bit of the prefix and its first bit
          inv_key_t probe;
          probe = base[bank];
          probe[address_bit(source, 128-length)] ^= 1'b1;
          prefix_probe(probe, bank, 1'b0, metas, wants, hits, rule_id);
          probe = base[bank];
          probe[address_bit(source, 127)] ^= 1'b1;
          prefix_probe(probe, bank, 1'b0, metas, wants, hits, rule_id);
        end
        if (length < 128) begin
          // the first bit past the prefix and the last bit of the address
          inv_key_t probe;
          probe = base[bank];
          probe[address_bit(source, 127-length)] ^= 1'b1;
          prefix_probe(probe, bank, 1'b1, metas, wants, hits, rule_id);
          probe = base[bank];
          probe[address_bit(source, 0)] ^= 1'b1;
          prefix_probe(probe, bank, 1'b1, metas, wants, hits, rule_id);
        end
      end

      // a field outside the profile
      begin
        inv_key_t probe;
        probe = base[bank];
        probe.l4_dst ^= 16'(1 << rng.below(16));
        probe.tun_vni ^= 24'(1 << rng.below(24));
        prefix_probe(probe, bank, 1'b1, metas, wants, hits, rule_id);
      end
    end

    wait_results();
    foreach (metas[idx]) begin
      inv_key_item seen;
      seen = result_of(metas[idx]);
      check(seen != null && (seen.hit && seen.rule_id == wants[idx]) == hits[idx] &&
                (hits[idx] || !seen.hit), $sformatf(
            "phase %0d probe meta %h: %s, %s of rule %0d expected", phase, metas[idx],
            (seen == null) ? "no result" : seen.hit ? $sformatf("rule %0d", seen.rule_id) :
            "miss", hits[idx] ? "a hit" : "a miss", wants[idx]));
    end
    probes += metas.size();
    metas.delete();
    wants.delete();
    hits.delete();
    settle();

    // empty banks for the next profiles
    for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
      exact_cmd(CMD_EXACT_DELETE, bank, base[bank], 0, 0, '0, 0, rec);
      u_host.wait_done(rec, 20000);
      check(rec.status == ST_OK, $sformatf("delete in bank %0d: %s", bank, rec.status.name()));
    end
  end
  note($sformatf("%0d prefix probes", probes));
endtask

// =============================================================================
// family_split
// =============================================================================
// 38.0.0.0/8 as ::ffff:38.0.0.0/104 and 2600::/8 share their leading
// address bits in release 1.0 terms. Each must hit only keys of its own
// family, exact and ternary, on ip_dst and on ip_src.
localparam int FAMILY_NONE = 0;
localparam int FAMILY_V4 = 4;
localparam int FAMILY_V6 = 6;

function automatic inv_key_t family_key(input int family, input bit on_source);
  inv_key_t value;
  bit [127:0] in_family;
  bit [127:0] out_family;
  value = stim.wide_key();
  case (family)
    FAMILY_V4: begin
      value.eth_type = 16'h0800;
      value.ip_label = '0;
      in_family = ipv4_mapped({8'd38, 24'(rng.next())});
      out_family = ipv4_mapped({8'(39 + rng.below(200)), 24'(rng.next())});
    end
    FAMILY_V6: begin
      value.eth_type = 16'h86DD;
      in_family = {8'h26, 120'(rng.wide())};
      out_family = {8'(8'h27 + rng.below(200)), 120'(rng.wide())};
    end
    default: begin
      // IPv4-compatible ::38.x.y.z and a mapped address with one bit of the
      // ffff cleared, both outside either family
      value.eth_type = 16'h86DD;
      in_family = rng.chance(50) ? {96'h0, 8'd38, 24'(rng.next())} :
          {80'h0, 16'hFFFF ^ 16'(1 << rng.below(16)), 8'd38, 24'(rng.next())};
      out_family = in_family;
    end
  endcase
  value.ip_src = on_source ? in_family : out_family;
  value.ip_dst = on_source ? out_family : in_family;
  return value;
endfunction

task automatic test_family_split();
  localparam int unsigned RULE_V4_EXACT = 41;
  localparam int unsigned RULE_V6_EXACT = 61;
  localparam int unsigned RULE_V4_DST = 42;
  localparam int unsigned RULE_V6_DST = 62;
  localparam int unsigned RULE_V4_SRC = 43;
  localparam int unsigned RULE_V6_SRC = 63;
  inv_key_t v4_exact;
  inv_key_t v6_exact;
  inv_key_t value;
  inv_cmd_rec rec;
  int unsigned winners[int unsigned];
  start_up();
  watch_reserve(3);

  // exact rules on ip_dst alone
  set_profile(0, fields('{FLD_IP_DST}), 0, 96 + 8, 32'hFA01_0000);
  set_profile(1, fields('{FLD_IP_DST}), 0, 8, 32'hFA01_0001);
  v4_exact = '0;
  v4_exact.ip_dst = ipv4_mapped(32'h2600_0000);
  wide_exact(0, v4_exact, RULE_V4_EXACT, 50, ST_OK, rec);
  v6_exact = '0;
  v6_exact.ip_dst = {8'h26, 120'h0};
  wide_exact(1, v6_exact, RULE_V6_EXACT, 50, ST_OK, rec);

  // ternary rules on one address and nothing else
  value = '0;
  value.ip_dst = ipv4_mapped(32'h2600_0000);
  wide_ternary(0, value, field_mask(fields('{FLD_IP_DST}), 0, 96 + 8), RULE_V4_DST, 40);
  value = '0;
  value.ip_dst = {8'h26, 120'h0};
  wide_ternary(1, value, field_mask(fields('{FLD_IP_DST}), 0, 8), RULE_V6_DST, 40);
  value = '0;
  value.ip_src = ipv4_mapped(32'h2600_0000);
  wide_ternary(2, value, field_mask(fields('{FLD_IP_SRC}), 96 + 8, 0), RULE_V4_SRC, 30);
  value = '0;
  value.ip_src = {8'h26, 120'h0};
  wide_ternary(3, value, field_mask(fields('{FLD_IP_SRC}), 8, 0), RULE_V6_SRC, 30);

  // first with the exact rules, then with the exact rules deleted so that
  // the ternary rules win
  for (int phase = 0; phase < 2; phase++) begin
    int unsigned metas[$];
    int families[$];
    key_kind.delete();
    for (int idx = 0; idx < 300; idx++) begin
      int family;
      bit on_source;
      family = (idx % 3 == 0) ? FAMILY_V4 : (idx % 3 == 1) ? FAMILY_V6 : FAMILY_NONE;
      on_source = rng.chance(40);
      metas.push_back(next_meta);
      families.push_back(family);
      offer_kind(family_key(family, on_source), family);
    end
    wait_results();
    foreach (metas[idx]) begin
      inv_key_item seen;
      bit ok;
      seen = result_of(metas[idx]);
      if (seen == null) begin
        fail($sformatf("no result for family key meta %h", metas[idx]));
        continue;
      end
      case (families[idx])
        FAMILY_V4:
        ok = seen.hit && (seen.rule_id == RULE_V4_EXACT || seen.rule_id == RULE_V4_DST ||
                          seen.rule_id == RULE_V4_SRC);
        FAMILY_V6:
        ok = seen.hit && (seen.rule_id == RULE_V6_EXACT || seen.rule_id == RULE_V6_DST ||
                          seen.rule_id == RULE_V6_SRC);
        default: ok = !seen.hit;
      endcase
      check(ok, $sformatf("phase %0d, key of family %0d (meta %h): %s", phase, families[idx],
                          metas[idx], seen.hit ? $sformatf("rule %0d", seen.rule_id) : "miss"));
      if (seen.hit) winners[seen.rule_id]++;
    end
    settle();
    if (phase == 0) begin
      exact_cmd(CMD_EXACT_DELETE, 0, v4_exact, 0, 0, '0, 0, rec);
      u_host.wait_done(rec, 20000);
      exact_cmd(CMD_EXACT_DELETE, 1, v6_exact, 0, 0, '0, 0, rec);
      u_host.wait_done(rec, 20000);
    end
  end
  foreach (winners[rule_id]) note($sformatf("rule %0d won %0d keys", rule_id, winners[rule_id]));
  check(winners.exists(RULE_V4_EXACT) && winners.exists(RULE_V6_EXACT) &&
            winners.exists(RULE_V4_DST) && winners.exists(RULE_V6_DST) &&
            winners.exists(RULE_V4_SRC) && winners.exists(RULE_V6_SRC),
        "not every family rule won a key");
endtask

// =============================================================================
// wide_fill
// =============================================================================
// Keys with a chosen hash: the CRC is affine in the key, so the L4 ports
// are solved for the model's CRC of the key with the bank's seed.
function automatic inv_key_t spec_key_with_hash(inv_key_t base, logic [31:0] seed,
                                                logic [31:0] target);
  /* verilator no_inline_task */
  inv_key_t key;
  logic [31:0] origin;
  logic [31:0] columns[32];
  key = base;
  {key.l4_src, key.l4_dst} = '0;
  origin = spec_crc32c(seed, key);
  for (int col = 0; col < 32; col++) begin
    inv_key_t probe;
    probe = key;
    {probe.l4_src, probe.l4_dst} = 32'd1 << col;
    columns[col] = spec_crc32c(seed, probe) ^ origin;
  end
  {key.l4_src, key.l4_dst} = inv_gf2_pkg::solve_gf2(columns, target ^ origin);
  return key;
endfunction

task automatic test_wide_fill();
  localparam logic [31:0] WIDE_SEED = 32'h51DE_0000;
  localparam int unsigned PAIR_KEYS = 2 * BUCKET_SLOTS + STASH_SLOTS;
  int unsigned fill_banks;
  inv_key_t same_pair[$];
  int unsigned pair_ids[$];
  int unsigned metas[$];
  logic [31:0] target;
  inv_cmd_rec rec;
  if (!$value$plusargs("banks=%d", fill_banks) || fill_banks > NUM_BANKS) fill_banks = NUM_BANKS;
  start_up();
  watch_reserve(3);
  model_self_check();
  for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
    set_profile(bank, '1, 128, 128, WIDE_SEED + bank);
  end

  // Sixteen keys on one pair of buckets fill both buckets and the stash.
  // Every move of a kick chain stays on the same two buckets, so the
  // seventeenth is refused and the table is left as it was.
  target = rng.next();
  for (int idx = 0; idx <= int'(PAIR_KEYS); idx++) begin
    inv_key_t value;
    value = spec_key_with_hash(stim.wide_key(), WIDE_SEED, target);
    check(spec_crc32c(WIDE_SEED, value) == target, "key solved for a hash does not have it");
    same_pair.push_back(value);
    pair_ids.push_back(alloc_rule());
  end
  for (int idx = 0; idx <= int'(PAIR_KEYS); idx++) begin
    wide_exact(0, same_pair[idx], pair_ids[idx], 200, (idx < int'(PAIR_KEYS)) ? ST_OK : ST_FULL,
               rec);
    if (idx == int'(PAIR_KEYS)) begin
      check(rec.done_cycle - rec.response_cycle <= INSERT_BOUND + POLL_SLACK, $sformatf(
            "FULL insert read %0d cycles after its doorbell response, bound %0d",
            rec.done_cycle - rec.response_cycle, INSERT_BOUND));
    end
  end
  foreach (same_pair[idx]) begin
    metas.push_back(next_meta);
    offer_key(same_pair[idx], 100);
  end
  wait_results();
  foreach (metas[idx]) begin
    inv_key_item seen;
    seen = result_of(metas[idx]);
    if (idx < int'(PAIR_KEYS)) begin
      check(seen != null && seen.hit && seen.rule_id == pair_ids[idx], $sformatf(
            "key %0d of the full bucket pair: %s, rule %0d expected", idx,
            (seen == null) ? "no result" : seen.hit ? $sformatf("rule %0d", seen.rule_id) :
            "miss", pair_ids[idx]));
    end else begin
      check(seen != null && !seen.hit, "the refused key hits");
    end
  end
  settle();
  check_stats(pair_ids[0]);
  for (int idx = 0; idx < int'(PAIR_KEYS); idx++) begin
    exact_cmd(CMD_EXACT_DELETE, 0, same_pair[idx], 0, 0, '0, 0, rec);
    u_host.wait_done(rec, 20000);
    check(rec.status == ST_OK, $sformatf("delete of pair key %0d: %s", idx, rec.status.name()));
  end

  // random 512-bit keys into each bank up to its first FULL
  u_host.poll_gap = 1;
  u_host.max_outstanding = 8;
  for (int bank = 0; bank < int'(fill_banks); bank++) begin
    inv_key_t keys[$];
    int unsigned placed;
    int unsigned scanned;
    int unsigned at_full;
    bit full;
    full = 1'b0;
    placed = 0;
    at_full = 0;
    scanned = u_host.history.size();
    while (!full) begin
      inv_key_t value;
      value = stim.wide_key();
      exact_cmd(CMD_EXACT_INSERT, bank, value, bank * BANK_ENTRIES + placed + 1, 100 + bank,
                forward_action(bank), 0, rec);
      keys.push_back(value);
      while (!full && scanned < u_host.history.size() && u_host.history[scanned].done) begin
        if (u_host.history[scanned].status == ST_FULL) full = 1'b1;
        else if (u_host.history[scanned].status == ST_OK) at_full++;
        scanned++;
      end
      placed++;
      if (placed > BANK_ENTRIES + STASH_SLOTS + 16) begin
        fail($sformatf("bank %0d took %0d inserts without FULL", bank, placed));
        break;
      end
    end
    u_host.wait_all(100000);
    note($sformatf("bank %0d: first FULL at %0d of %0d entries (%0d.%0d%%)", bank, at_full,
                   BANK_ENTRIES, at_full * 100 / BANK_ENTRIES, at_full * 1000 / BANK_ENTRIES % 10));
    check(full && at_full * 100 >= 90 * BANK_ENTRIES, $sformatf(
          "bank %0d full at %0d of %0d entries", bank, at_full, BANK_ENTRIES));

    // every key, placed or refused, as the model says
    foreach (keys[idx]) offer_key(keys[idx], 64);
    settle();
  end
endtask

// =============================================================================
// wide_tcam_update
// =============================================================================
// Ternary writes on whole-key masks while a key is offered in every cycle.
// Each slot is written, deleted and written again with a new value, and
// keys made of slices of the old and the new value, which match neither,
// must never hit. Every write is timed from its doorbell response to the
// rise of irq_o with only the cpl cause enabled.
localparam int KIND_NEW = 1;
localparam int KIND_OLD = 2;
localparam int KIND_MIX = 3;
localparam int KIND_OTHER = 4;

function automatic inv_key_t slice_mix(input inv_key_t left, input inv_key_t right);
  inv_key_t value;
  value = left;
  for (int slice = 0; slice < int'(KEY_W / TCAM_SLICE_BITS); slice++) begin
    if (rng.chance(50)) begin
      for (int bit_idx = 0; bit_idx < int'(TCAM_SLICE_BITS); bit_idx++) begin
        value[slice*TCAM_SLICE_BITS+bit_idx] = right[slice*TCAM_SLICE_BITS+bit_idx];
      end
    end
  end
  return value;
endfunction

task automatic test_wide_tcam_update();
  localparam int unsigned SLOTS = 4;
  int unsigned writes;
  inv_key_t current[SLOTS];
  inv_key_t previous[SLOTS];
  int unsigned write_rule[int unsigned];
  int unsigned new_hits[int unsigned];
  inv_cmd_rec timed[$];
  longint worst;
  bit keys_stop;
  int unsigned mixes;
  if (!$value$plusargs("writes=%d", writes)) writes = 24;
  start_up();
  watch_reserve(3);
  setup_profiles();
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_CPL);
  for (int slot = 0; slot < int'(SLOTS); slot++) begin
    current[slot] = stim.wide_key();
    previous[slot] = current[slot];
  end

  u_keys.offer_always();
  keys_stop = 1'b0;
  key_kind.delete();
  starved_cycles = 0;
  loaded_cycles = 0;
  fork
    begin
      while (!keys_stop) begin
        if (u_keys.pending.size() < 64) begin
          for (int idx = 0; idx < 64; idx++) begin
            int unsigned slot;
            int unsigned pick;
            slot = rng.below(SLOTS);
            pick = rng.below(10);
            if (pick < 3) begin
              offer_kind(current[slot], KIND_NEW);
            end else if (pick < 5) begin
              offer_kind(previous[slot], KIND_OLD);
            end else if (pick < 9) begin
              inv_key_t mix;
              mix = slice_mix(previous[slot], current[slot]);
              if (mix == previous[slot] || mix == current[slot]) offer_kind(mix, KIND_OTHER);
              else offer_kind(mix, KIND_MIX);
            end else begin
              offer_kind(stim.wide_key(), KIND_OTHER);
            end
          end
        end
        @(posedge clk);
        if (key_valid) load_watch = 1'b1;
      end
      load_watch = 1'b0;
    end
    begin
      repeat (200) @(posedge clk);
      for (int round = 0; round < int'(writes); round++) begin
        int unsigned slot;
        int unsigned rule_id;
        inv_cmd_rec rec;
        inv_cmd_t cmd;
        slot = round % SLOTS;
        rule_id = alloc_rule();
        previous[slot] = current[slot];
        current[slot] = stim.wide_key();
        write_rule[rule_id] = round;
        tcam_cmd(CMD_TCAM_WRITE, slot, current[slot], '1, rule_id, 1 + rng.below(1000),
                 random_action(), 0, 1'b0, 0, rec);
        u_host.wait_done(rec, 20000);
        check(rec.status == ST_OK, $sformatf("TCAM_WRITE of slot %0d under keys: %s", slot,
                                             rec.status.name()));
        timed.push_back(rec);
        repeat (100 + rng.below(200)) @(posedge clk);

        // a modify now and then, never old priority with new action
        if (rng.chance(50)) begin
          cmd = rec.cmd;
          cmd.opcode = CMD_TCAM_MODIFY;
          cmd.prio = PRIO_W'(1 + rng.below(1000));
          cmd.action = random_action();
          u_host.run(cmd, rec);
          check(rec.status == ST_OK, $sformatf("TCAM_MODIFY of slot %0d: %s", slot,
                                               rec.status.name()));
          repeat (50 + rng.below(100)) @(posedge clk);
        end
        cmd = blank_cmd(CMD_TCAM_DELETE);
        cmd.slot = TSLOT_W'(slot);
        u_host.run(cmd, rec);
        check(rec.status == ST_OK, $sformatf("TCAM_DELETE of slot %0d: %s", slot,
                                             rec.status.name()));
      end
      keys_stop = 1'b1;
    end
  join
  wait_results();

  // bound of every write
  worst = 0;
  foreach (timed[idx]) begin
    longint latency;
    latency = posted_after(timed[idx]) - timed[idx].response_cycle;
    if (latency > worst) worst = latency;
    check(timed[idx].done && latency <= TCAM_WRITE_BOUND + IRQ_DELAY, $sformatf(
          "TCAM_WRITE %0d posted %0d cycles after its doorbell response, bound %0d", idx, latency,
          TCAM_WRITE_BOUND));
  end
  check(timed.size() == writes, $sformatf("%0d of %0d writes timed", timed.size(), writes));

  // no mixed key hits, and every written value was found
  mixes = 0;
  for (int idx = 0; idx < u_keys.results.size() && idx < u_keys.accepted.size(); idx++) begin
    int kind;
    kind = key_kind[u_keys.accepted[idx].meta];
    if (kind == KIND_MIX) begin
      mixes++;
      check(!u_keys.results[idx].hit, $sformatf(
            "key of slices of an old and a new value (meta %h) hit rule %0d",
            u_keys.accepted[idx].meta, u_keys.results[idx].rule_id));
    end
    if (u_keys.results[idx].hit && write_rule.exists(u_keys.results[idx].rule_id)) begin
      new_hits[u_keys.results[idx].rule_id]++;
    end
  end
  check(new_hits.size() == write_rule.size(), $sformatf(
        "%0d of %0d written rules were hit under the keys", new_hits.size(), write_rule.size()));
  check(starved_cycles == 0, $sformatf(
        "key port ready without a key offered in %0d of %0d loaded cycles", starved_cycles,
        loaded_cycles));
  note($sformatf("%0d ternary writes under keys every cycle, worst %0d cycles, bound %0d; %0d mixed keys",
                 writes, worst, TCAM_WRITE_BOUND, mixes));
  settle();
endtask
