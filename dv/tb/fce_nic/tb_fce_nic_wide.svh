// =============================================================================
// tb_fce_nic_wide.svh : tests of the 512-bit key and records
// =============================================================================

// =============================================================================
// Shared helpers
// =============================================================================
// key in the byte order of a stream beat, byte 0 in bits 7:0
function automatic logic [BEAT_W-1:0] beat_value(input byte_q_t data, input int unsigned first);
  /* verilator no_inline_task */
  logic [BEAT_W-1:0] value;
  value = '0;
  for (int idx = 0; idx < KEEP_W; idx++) begin
    if (first + idx < data.size()) value[8*idx+:8] = data[first+idx];
  end
  return value;
endfunction

// IPv4-mapped form of an address, written from the key layout
function automatic logic [127:0] mapped_v4(input logic [31:0] address);
  /* verilator no_inline_task */
  return {80'h0, 16'hFFFF, address};
endfunction

// tuser of each frame of a list on its port's tx, in frame order
task automatic check_tuser(input inv_frame list[$], input logic [TUSER_W-1:0] want[$],
                           input string what);
  inv_out_frame outs[2][$];
  int unsigned next_out[2];
  outs[0]  = u_tx0.frames;
  outs[1]  = u_tx1.frames;
  next_out = '{0, 0};
  foreach (list[idx]) begin
    int unsigned port;
    port = list[idx].port;
    if (next_out[port] >= outs[port].size()) begin
      fail($sformatf("%s frame %0d: not on tx", what, idx));
      continue;
    end
    check(outs[port][next_out[port]].tuser == want[idx], $sformatf(
          "%s frame %0d port %0d: tuser %h, %h expected",
          what,
          idx,
          port,
          outs[port][next_out[port]].tuser,
          want[idx]
          ));
    next_out[port]++;
  end
endtask

function automatic logic [TUSER_W-1:0] hit_of(input int unsigned rule_id);
  /* verilator no_inline_task */
  return {1'b1, RULE_ID_W'(rule_id)};
endfunction

// =============================================================================
// wide_records
// =============================================================================
// Both ports miss in the same cycle with tokens to spare, spaced and in
// back-to-back bursts of 8, with some frames hitting TO_HOST rules. Each
// record is checked beat by beat against the model before the records are
// matched as a whole by settle.
localparam int unsigned WIDE_PAIRS = 24;
localparam int unsigned WIDE_BURST = 8;
localparam int unsigned WIDE_HDR_BEATS = 2;

// record fields at the bit positions of the record format
task automatic check_record(input inv_frame frame, input inv_out_frame out, input int unsigned order);
  inv_parse_t parsed;
  inv_rule rule;
  inv_outcome outcome;
  logic [BEAT_W-1:0] key_beat;
  logic [BEAT_W-1:0] meta_beat;
  int unsigned length;
  int unsigned carried;
  int unsigned want_beats;
  string what;
  parsed  = parse_frame(frame.data, frame.port);
  rule    = model.lookup(parsed.key, model.version);
  outcome = frame_outcome(frame.data, parsed, rule, port_cfg[frame.port]);
  length  = frame.data.size();
  carried = (length < EXC_BYTES) ? length : EXC_BYTES;
  want_beats = WIDE_HDR_BEATS + (carried + KEEP_W - 1) / KEEP_W;
  what = $sformatf("port %0d record %0d (frame %0d, len %0d)", frame.port, order, frame.id, length);

  // whole record
  check(out.beats == want_beats && out.data.size() == WIDE_HDR_BEATS * KEEP_W + carried,
        $sformatf("%s: %0d beats and %0d bytes, %0d beats and %0d bytes expected", what, out.beats,
                  out.data.size(), want_beats, WIDE_HDR_BEATS * KEEP_W + carried));
  if (out.data.size() < WIDE_HDR_BEATS * KEEP_W) return;

  // key beat
  key_beat = beat_value(out.data, 0);
  check(key_beat == KEY_W'(parsed.key), $sformatf(
        "%s: key beat %h, model key %h", what, key_beat, parsed.key));

  // metadata beat, sequence number informative only
  meta_beat = beat_value(out.data, KEEP_W);
  check(meta_beat[BEAT_W-1:45] == '0, $sformatf(
        "%s: metadata beat bits 511:45 not zero (%h)", what, meta_beat[BEAT_W-1:45]));
  check(meta_beat[44:42] == 3'(outcome.reason) && meta_beat[41] == 1'(frame.port) &&
          meta_beat[32] == (rule != null) &&
          meta_beat[31:14] == ((rule != null) ? RULE_ID_W'(rule.rule_id) : '0) &&
          meta_beat[13:0] == LEN_W'(length), $sformatf(
        {"%s: reason %0d port %0d hit %0d rule %0d length %0d, model reason %0d hit %0d ",
         "rule %0d"},
        what,
        meta_beat[44:42],
        meta_beat[41],
        meta_beat[32],
        meta_beat[31:14],
        meta_beat[13:0],
        outcome.reason,
        rule != null,
        (rule != null) ? rule.rule_id : 0
        ));

  // frame bytes as received
  begin
    int diff;
    diff = -1;
    for (int idx = 0; idx < int'(carried) && diff < 0; idx++) begin
      if (WIDE_HDR_BEATS * KEEP_W + idx >= out.data.size() ||
          out.data[WIDE_HDR_BEATS*KEEP_W+idx] != frame.data[idx]) begin
        diff = idx;
      end
    end
    check(diff < 0, $sformatf("%s: frame byte %0d differs", what, diff));
  end
endtask

// every record of the frames sent since the last settle, per port in frame
// order, before settle matches them again
task automatic check_records(input inv_frame sent[$], output int unsigned count);
  inv_frame expected[2][$];
  inv_out_frame seen[2][$];
  count = 0;
  foreach (sent[idx]) begin
    inv_parse_t parsed;
    inv_outcome outcome;
    parsed  = parse_frame(sent[idx].data, sent[idx].port);
    outcome = frame_outcome(sent[idx].data, parsed, model.lookup(parsed.key, model.version),
                            port_cfg[sent[idx].port]);
    if (outcome.record) expected[sent[idx].port].push_back(sent[idx]);
  end
  foreach (u_exc.frames[idx]) begin
    inv_out_frame out;
    out = u_exc.frames[idx];
    seen[(out.data.size() > HDR_PORT_BYTE) ? int'(out.data[HDR_PORT_BYTE][1]) : 0].push_back(out);
  end
  for (int port = 0; port < 2; port++) begin
    check(seen[port].size() == expected[port].size(), $sformatf(
          "port %0d: %0d records, %0d expected", port, seen[port].size(), expected[port].size()));
    foreach (expected[port][idx]) begin
      if (idx < seen[port].size()) check_record(expected[port][idx], seen[port][idx], idx);
    end
    count += seen[port].size();
  end
endtask

// a pair of frames, one a port, offered in one cycle
task automatic wide_pair(input inv_frame_spec_t specs[2], input longint at, ref inv_frame sent[$]);
  inv_frame pair[2];
  for (int port = 0; port < 2; port++) begin
    pair[port] = make_frame(port, specs[port]);
    pair[port].burst = 1'b1;
    pair[port].not_before = at;
    sent.push_back(pair[port]);
  end
  send_frame(pair[0]);
  send_frame(pair[1]);
endtask

task automatic test_wide_records();
  inv_frame sent[$];
  inv_frame_spec_t hosted[2];
  int unsigned lengths[8];
  int unsigned records;
  int unsigned total;
  inv_cmd_rec rec;
  start_up();
  setup_profiles();
  set_tokens(0, TOKEN_ROOM_PERIOD, WIDE_BURST);
  set_tokens(1, TOKEN_ROOM_PERIOD, WIDE_BURST);
  lengths = '{60, 64, 65, 100, 128, 129, 200, 1000};
  total = 0;

  // one TO_HOST flow a port, on ternary rules of the whole key but in_port
  for (int port = 0; port < 2; port++) begin
    inv_action_t action;
    inv_key_t mask;
    hosted[port] = deep_flow();
    action = random_action(1'b0);
    action.kind = ACT_TO_HOST;
    mask = full_mask();
    mask.in_port = '0;
    tcam_write(port, key_of(hosted[port], 0), mask, 100 + port, 500, action, 1'b0, 0, rec);
  end
  u_host.wait_all(10000);

  // spaced pairs, every length, misses and TO_HOST hits
  for (int idx = 0; idx < int'(WIDE_PAIRS); idx++) begin
    inv_frame_spec_t specs[2];
    for (int port = 0; port < 2; port++) begin
      specs[port] = (idx % 4 == 3) ? hosted[port] : rng.chance(40) ? deep_flow() : random_flow(30);
      specs[port].length = int'(lengths[(idx + 3 * port) % 8]);
    end
    wide_pair(specs, cycle + 40, sent);
    wait_sources();
  end
  drain();
  check_records(sent, records);
  total += records;
  foreach (sent[idx]) begin
    if (idx % 2 == 1) begin
      check(sent[idx].first_cycle == sent[idx-1].first_cycle, $sformatf(
            "pair %0d started in cycles %0d and %0d", idx / 2, sent[idx-1].first_cycle,
            sent[idx].first_cycle));
    end
  end
  settle();
  sent.delete();

  // back-to-back bursts of misses that use every token, short then long
  foreach (lengths[round]) begin
    longint at;
    if (round % 4 != 0) continue;
    repeat (TOKEN_ROOM_PERIOD * WIDE_BURST + 50) @(posedge clk);
    at = cycle + 20;
    for (int idx = 0; idx < int'(WIDE_BURST); idx++) begin
      inv_frame_spec_t specs[2];
      for (int port = 0; port < 2; port++) begin
        specs[port] = random_flow(30);
        specs[port].length = int'(lengths[round+idx%4]);
      end
      wide_pair(specs, at, sent);
      at += longint'((specs[0].length + WIRE_EXTRA) * 36 / 1000) + 1;
    end
    wait_sources();
    foreach (sent[idx]) begin
      if (idx % 2 == 1) begin
        check(sent[idx].first_cycle == sent[idx-1].first_cycle, $sformatf(
              "burst pair %0d started in cycles %0d and %0d", idx / 2, sent[idx-1].first_cycle,
              sent[idx].first_cycle));
      end
    end
    drain();
    check_records(sent, records);
    check(records == 2 * WIDE_BURST, $sformatf(
          "burst of %0d misses a port: %0d records, %0d expected", WIDE_BURST, records,
          2 * WIDE_BURST));
    total += records;
    settle();
    sent.delete();
  end
  note($sformatf("%0d records checked beat by beat", total));
endtask

// =============================================================================
// wide_prefixes_nic
// =============================================================================
// A bank whose profile enables ip_src and ip_dst with IPv4 prefixes of
// 96 + n bits holds one rule. Frames flip single address bits on both sides
// of each prefix boundary, and a frame without IPv4 carries zero addresses.
// Then ternary rules with a mask of all 512 bits match only the very key.
localparam int unsigned PREFIX_ROUNDS = 7;

// address bit b of an IPv4 address is bit b of the 128-bit address
function automatic bit inside_prefix(input int unsigned bit_index, input int unsigned prefix);
  /* verilator no_inline_task */
  return bit_index + prefix >= 128;
endfunction

// the last bit inside and the first bit outside the prefix, where these are
// IPv4 address bits, and one bit at random
function automatic void boundary_bits(input int unsigned prefix, ref int unsigned list[$]);
  list.delete();
  if (prefix > 96) list.push_back(128 - prefix);
  if (prefix >= 96 && prefix < 128) list.push_back(127 - prefix);
  list.push_back(rng.below(32));
endfunction

task automatic prefix_round(input int unsigned bank, input int unsigned src_prefix,
                            input int unsigned dst_prefix);
  inv_frame_spec_t base;
  inv_frame_spec_t spec;
  inv_frame list[$];
  logic [TUSER_W-1:0] want[$];
  int unsigned bits[$];
  int unsigned rule_id;
  int unsigned hits;
  int unsigned misses;
  inv_cmd_t cmd;
  inv_cmd_rec rec;
  string what;
  what = $sformatf("bank %0d prefixes %0d and %0d", bank, src_prefix, dst_prefix);

  cmd = blank_cmd(CMD_PROFILE_SET);
  cmd.bank = BANK_W'(bank);
  cmd.profile.field_en = fields('{FLD_IP_SRC, FLD_IP_DST});
  cmd.profile.src_prefix = 8'(src_prefix);
  cmd.profile.dst_prefix = 8'(dst_prefix);
  cmd.profile.seed = rng.next();
  u_host.run_expect(cmd, ST_OK, rec);

  base = random_flow(30);
  base.length = 60 + int'(rng.below(100));
  rule_id = alloc_rule();
  exact_insert(bank, key_of(base, 0), rule_id, 100, forward_to(40 + bank), 0, rec);
  u_host.wait_done(rec, 5000);
  check(rec.done && rec.status == ST_OK, $sformatf("%s: insert %s", what, rec.status.name()));

  // frames and the outcome the prefixes give
  list.push_back(make_frame(0, base));
  want.push_back(hit_of(rule_id));
  list.push_back(make_frame(1, base));
  want.push_back(hit_of(rule_id));
  boundary_bits(src_prefix, bits);
  foreach (bits[idx]) begin
    spec = base;
    spec.ip_src ^= 32'h1 << bits[idx];
    list.push_back(make_frame(idx % 2, spec));
    want.push_back(inside_prefix(bits[idx], src_prefix) ? '0 : hit_of(rule_id));
  end
  boundary_bits(dst_prefix, bits);
  foreach (bits[idx]) begin
    spec = base;
    spec.ip_dst ^= 32'h1 << bits[idx];
    list.push_back(make_frame(idx % 2, spec));
    want.push_back(inside_prefix(bits[idx], dst_prefix) ? '0 : hit_of(rule_id));
  end
  // zero addresses match the mapped ones only where no prefix reaches the
  // 0xFFFF of the mapped form
  spec = base;
  spec.ipv4 = 1'b0;
  spec.ether_type = 16'h88B5;
  list.push_back(make_frame(0, spec));
  want.push_back((src_prefix < 17 && dst_prefix < 17) ? hit_of(rule_id) : '0);

  hits = 0;
  misses = 0;
  foreach (list[idx]) begin
    list[idx].gap = 8;
    send_frame(list[idx]);
    if (want[idx] != '0) hits++;
    else misses++;
  end
  drain();
  check_tuser(list, want, what);
  settle();
  note($sformatf("%s: %0d hits and %0d misses expected", what, hits, misses));

  cmd = blank_cmd(CMD_EXACT_DELETE);
  cmd.bank = BANK_W'(bank);
  cmd.key = key_of(base, 0);
  u_host.run_expect(cmd, ST_OK, rec);
endtask

task automatic test_wide_prefixes_nic();
  int unsigned src_list[PREFIX_ROUNDS];
  int unsigned dst_list[PREFIX_ROUNDS];
  inv_frame_spec_t base;
  inv_frame_spec_t spec;
  inv_frame_spec_t other;
  inv_frame list[$];
  logic [TUSER_W-1:0] want[$];
  inv_key_t value;
  int unsigned rule_id;
  int unsigned shifted_id;
  inv_cmd_t cmd;
  inv_cmd_rec rec;
  start_up();

  // every prefix on each side, 96 + n for n = 0, 1, 8, 24, 31, 32, and 0
  src_list = '{0, 96, 97, 104, 120, 127, 128};
  dst_list = '{128, 127, 120, 104, 97, 96, 0};
  for (int round = 0; round < int'(PREFIX_ROUNDS); round++) begin
    prefix_round(round % NUM_BANKS, src_list[round], dst_list[round]);
  end

  // ternary rules with every key bit in the mask
  base = random_flow(0);
  base.length = 100;
  rule_id = alloc_rule();
  tcam_write(0, key_of(base, 0), full_mask(), rule_id, 100, forward_to(50), 1'b0, 0, rec);
  other = random_flow(0);
  other.length = 100;
  value = key_of(other, 0);
  value.reserved[0] = 1'b1;
  shifted_id = alloc_rule();
  tcam_write(1, value, full_mask(), shifted_id, 100, forward_to(51), 1'b0, 0, rec);
  u_host.wait_all(10000);

  list.push_back(make_frame(0, base));
  want.push_back(hit_of(rule_id));
  list.push_back(make_frame(1, base));
  want.push_back('0);
  spec = base;
  spec.eth_src ^= 48'h1 << 47;
  list.push_back(make_frame(0, spec));
  want.push_back('0);
  spec = base;
  spec.ip_src ^= 32'h1;
  list.push_back(make_frame(0, spec));
  want.push_back('0);
  spec = base;
  spec.tos ^= 8'h4;
  list.push_back(make_frame(0, spec));
  want.push_back('0);
  spec = base;
  spec.l4_dst ^= 16'h1;
  list.push_back(make_frame(0, spec));
  want.push_back('0);
  spec = base;
  spec.more_fragments = 1'b1;
  list.push_back(make_frame(0, spec));
  want.push_back('0);
  // a reserved bit set in the value is never matched
  list.push_back(make_frame(0, other));
  want.push_back('0);
  foreach (list[idx]) begin
    list[idx].gap = 8;
    send_frame(list[idx]);
  end
  drain();
  check_tuser(list, want, "ternary mask of 512 bits");
  settle();

  cmd = blank_cmd(CMD_TCAM_DELETE);
  cmd.slot = 0;
  u_host.run_expect(cmd, ST_OK, rec);
  cmd.slot = 1;
  u_host.run_expect(cmd, ST_OK, rec);
endtask

// =============================================================================
// family_split_nic
// =============================================================================
// An IPv4 rule on ::ffff:38.0.0.0/104 and an IPv6 rule of higher priority
// on 2600::/8 share the leading address bits of 38.0.0.0/8. Frames to
// 38.x.x.x must hit the IPv4 rule, and miss once it is removed, first with
// ternary rules and then with exact rules in two banks.
localparam logic [31:0] SPLIT_V4_NET = 32'h2600_0000;
localparam logic [127:0] SPLIT_V6_NET = 128'h2600_0000_0000_0000_0000_0000_0000_0000;

task automatic split_frames(output inv_frame list[$], output logic [31:0] destinations[$]);
  logic [31:0] targets[4];
  list.delete();
  destinations.delete();
  targets = '{32'h2601_0203, 32'h26C8_0709, {8'h26, 24'(rng.next())}, 32'h2701_0203};
  foreach (targets[idx]) begin
    for (int port = 0; port < 2; port++) begin
      inv_frame_spec_t spec;
      spec = random_flow(30);
      spec.ip_dst = targets[idx];
      spec.length = 60 + int'(rng.below(100));
      list.push_back(make_frame(port, spec));
      list[list.size()-1].gap = 8;
      destinations.push_back(targets[idx]);
    end
  end
endtask

// the IPv4 rule while it is installed, then nothing
task automatic split_check(input int unsigned v4_rule, input bit v4_live, input string what);
  inv_frame list[$];
  logic [31:0] destinations[$];
  logic [TUSER_W-1:0] want[$];
  split_frames(list, destinations);
  foreach (list[idx]) begin
    want.push_back((v4_live && destinations[idx][31:24] == 8'h26) ? hit_of(v4_rule) : '0);
    send_frame(list[idx]);
  end
  drain();
  check_tuser(list, want, what);
  settle();
endtask

task automatic test_family_split_nic();
  inv_key_t v4_key;
  inv_key_t v6_key;
  int unsigned v4_rule;
  int unsigned v6_rule;
  inv_cmd_t cmd;
  inv_cmd_rec rec;
  start_up();
  v4_key = '0;
  v4_key.ip_dst = mapped_v4(SPLIT_V4_NET);
  v6_key = '0;
  v6_key.ip_dst = SPLIT_V6_NET;

  // ternary pair, without eth_type
  v4_rule = alloc_rule();
  v6_rule = alloc_rule();
  tcam_write(0, v4_key, field_mask(fields('{FLD_IP_DST}), 0, V4_PREFIX + 8), v4_rule, 100,
             forward_to(60), 1'b0, 0, rec);
  u_host.wait_done(rec, 5000);
  check(rec.status == ST_OK, $sformatf("ternary IPv4 rule: %s", rec.status.name()));
  tcam_write(1, v6_key, field_mask(fields('{FLD_IP_DST}), 0, 8), v6_rule, 200, forward_to(61),
             1'b0, 0, rec);
  u_host.wait_done(rec, 5000);
  check(rec.status == ST_OK, $sformatf("ternary IPv6 rule: %s", rec.status.name()));
  split_check(v4_rule, 1'b1, "ternary pair");
  cmd = blank_cmd(CMD_TCAM_DELETE);
  cmd.slot = 0;
  u_host.run_expect(cmd, ST_OK, rec);
  split_check(v4_rule, 1'b0, "ternary IPv6 rule alone");
  cmd.slot = 1;
  u_host.run_expect(cmd, ST_OK, rec);

  // exact pair, bank 0 on /104 and bank 1 on /8
  for (int bank = 0; bank < 2; bank++) begin
    cmd = blank_cmd(CMD_PROFILE_SET);
    cmd.bank = BANK_W'(bank);
    cmd.profile.field_en = fields('{FLD_IP_DST});
    cmd.profile.dst_prefix = (bank == 0) ? 8'(V4_PREFIX + 8) : 8'd8;
    cmd.profile.seed = rng.next();
    u_host.run_expect(cmd, ST_OK, rec);
  end
  v4_rule = alloc_rule();
  v6_rule = alloc_rule();
  exact_insert(0, v4_key, v4_rule, 100, forward_to(62), 0, rec);
  u_host.wait_done(rec, 5000);
  check(rec.status == ST_OK, $sformatf("exact IPv4 rule: %s", rec.status.name()));
  exact_insert(1, v6_key, v6_rule, 200, forward_to(63), 0, rec);
  u_host.wait_done(rec, 5000);
  check(rec.status == ST_OK, $sformatf("exact IPv6 rule: %s", rec.status.name()));
  split_check(v4_rule, 1'b1, "exact pair");
  cmd = blank_cmd(CMD_EXACT_DELETE);
  cmd.bank = 0;
  cmd.key = v4_key;
  u_host.run_expect(cmd, ST_OK, rec);
  split_check(v4_rule, 1'b0, "exact IPv6 rule alone");
  cmd.bank = 1;
  cmd.key = v6_key;
  u_host.run_expect(cmd, ST_OK, rec);
endtask
