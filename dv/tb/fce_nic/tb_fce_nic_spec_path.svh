// =============================================================================
// tb_fce_nic_spec_path.svh : specification trace tests, frame path
// =============================================================================

// =============================================================================
// Key layout and hash, written from the specification
// =============================================================================
localparam int unsigned LAYOUT_FIELDS = 15;
localparam int unsigned LAYOUT_W = 512;
localparam logic [31:0] CRC32C_REFLECTED = 32'h82F6_3B78;

typedef logic [LAYOUT_W-1:0] layout_key_t;

// bits of field number n in the key layout
function automatic layout_key_t layout_mask(input int unsigned field);
  int unsigned high;
  int unsigned low;
  layout_key_t mask;
  case (field)
    0:       {high, low} = {32'd511, 32'd496};
    13:      {high, low} = {32'd495, 32'd472};
    1:       {high, low} = {32'd471, 32'd424};
    2:       {high, low} = {32'd423, 32'd376};
    3:       {high, low} = {32'd375, 32'd360};
    4:       {high, low} = {32'd359, 32'd348};
    5:       {high, low} = {32'd347, 32'd345};
    6:       {high, low} = {32'd344, 32'd217};
    7:       {high, low} = {32'd216, 32'd89};
    8:       {high, low} = {32'd88, 32'd81};
    9:       {high, low} = {32'd80, 32'd75};
    14:      {high, low} = {32'd74, 32'd55};
    10:      {high, low} = {32'd54, 32'd39};
    11:      {high, low} = {32'd38, 32'd23};
    default: {high, low} = {32'd22, 32'd15};
  endcase
  mask = '0;
  for (int unsigned bit_index = low; bit_index <= high; bit_index++) mask[bit_index] = 1'b1;
  return mask;
endfunction

// mask of a field-enable map without prefixes (ip_src and ip_dst disabled)
function automatic layout_key_t layout_enable_mask(input logic [LAYOUT_FIELDS-1:0] field_en);
  layout_key_t mask;
  mask = '0;
  for (int field = 0; field < int'(LAYOUT_FIELDS); field++) begin
    if (field_en[field]) mask |= layout_mask(field);
  end
  return mask;
endfunction

// fields in which two keys differ, one bit per field number
function automatic logic [LAYOUT_FIELDS-1:0] layout_differ(input layout_key_t left,
                                                           input layout_key_t right);
  logic [LAYOUT_FIELDS-1:0] map;
  for (int field = 0; field < int'(LAYOUT_FIELDS); field++) begin
    map[field] = ((left ^ right) & layout_mask(field)) != '0;
  end
  return map;
endfunction

// CRC-32C of a masked key, bit by bit from the seed, key bit 511 first
function automatic logic [31:0] spec_crc(input logic [31:0] seed, input layout_key_t key);
  /* verilator no_inline_task */
  logic [31:0] crc;
  crc = seed;
  for (int bit_index = LAYOUT_W - 1; bit_index >= 0; bit_index--) begin
    bit feedback;
    feedback = crc[0] ^ key[bit_index];
    crc = (crc >> 1) ^ (feedback ? CRC32C_REFLECTED : 32'h0);
  end
  return crc;
endfunction

function automatic int unsigned row_bits();
  /* verilator no_inline_task */
  return $clog2(BANK_ENTRIES / 8);
endfunction

// =============================================================================
// spec_profile_hash
// =============================================================================
// Each of the fields 1, 5, 9 and 12 is the only field of a profile. One rule
// is installed on a base frame, and variants of the frame differ in single
// fields or in all fields but the enabled one. A variant hits exactly when
// the enabled field is unchanged.
localparam int unsigned ENABLE_QUEUE = 30;
localparam int unsigned PAIR_ENTRIES = 16;  // two buckets of 4 ways and the stash

// base flow of a field round, with TCI and ports chosen so that tag,
// fragment and malformed variants change the flags alone for field 12
function automatic inv_frame_spec_t enable_base(input int unsigned field);
  inv_frame_spec_t spec;
  spec = random_flow(0);
  spec.tags = 1;
  spec.outer_tpid = TPID_CTAG;
  spec.proto = PROTO_TCP;
  spec.length = 100;
  if (field == FLD_FLAGS) begin
    spec.outer_tci = 16'h1000;
    spec.l4_src = 16'h0;
    spec.l4_dst = 16'h0;
  end else begin
    spec.outer_tci = {3'(1 + rng.below(7)), 1'b0, 12'(1 + rng.below(4000))};
  end
  return spec;
endfunction

// single-field variants of a base flow, and one changing every field but one
task automatic enable_variants(input inv_frame_spec_t base, input int unsigned keep_field,
                               ref inv_frame list[$]);
  inv_frame_spec_t spec;
  inv_frame frame;

  list.push_back(make_frame(0, base));
  list.push_back(make_frame(1, base));
  spec = base;
  spec.eth_src ^= 48'h1 << rng.below(48);
  list.push_back(make_frame(0, spec));
  spec = base;
  spec.eth_dst ^= 48'h1 << rng.below(48);
  list.push_back(make_frame(0, spec));
  spec = base;
  spec.ipv4 = 1'b0;
  spec.ether_type = 16'h88B5;
  list.push_back(make_frame(0, spec));
  spec = base;
  spec.outer_tci[11:0] ^= 12'h1 << rng.below(12);
  list.push_back(make_frame(0, spec));
  spec = base;
  spec.outer_tci[15:13] ^= 3'h1 << rng.below(3);
  list.push_back(make_frame(0, spec));
  spec = base;
  spec.ip_src ^= 32'h1 << rng.below(32);
  list.push_back(make_frame(0, spec));
  spec = base;
  spec.ip_dst ^= 32'h1 << rng.below(32);
  list.push_back(make_frame(0, spec));
  spec = base;
  spec.proto = PROTO_UDP;
  list.push_back(make_frame(0, spec));
  spec = base;
  spec.tos ^= 8'h4 << rng.below(6);
  list.push_back(make_frame(0, spec));
  spec = base;
  spec.tos ^= 8'h3;
  list.push_back(make_frame(0, spec));
  spec = base;
  spec.l4_src ^= 16'h1 << rng.below(16);
  list.push_back(make_frame(0, spec));
  spec = base;
  spec.l4_dst ^= 16'h1 << rng.below(16);
  list.push_back(make_frame(0, spec));

  // flags: untagged, first fragment, L4 header cut by the frame end
  spec = base;
  spec.tags = 0;
  list.push_back(make_frame(0, spec));
  spec = base;
  spec.more_fragments = 1'b1;
  list.push_back(make_frame(0, spec));
  spec = base;
  spec.ip_options = 40;
  spec.length = 120;
  frame = make_frame(0, spec);
  while (frame.data.size() > 14 + 4 * spec.tags + 60 + 2) void'(frame.data.pop_back());
  list.push_back(frame);

  // every field but the kept one
  spec = random_flow(0);
  spec.tags = 1;
  spec.outer_tci = {3'(1 + rng.below(7)), 1'b0, 12'(1 + rng.below(4000))};
  spec.proto = (base.proto == PROTO_TCP) ? PROTO_UDP : PROTO_TCP;
  spec.eth_src = ~base.eth_src;
  spec.eth_dst = ~base.eth_dst;
  spec.ip_src = ~base.ip_src;
  spec.ip_dst = ~base.ip_dst;
  spec.tos = ~base.tos;
  spec.l4_src = ~base.l4_src;
  spec.l4_dst = ~base.l4_dst;
  spec.more_fragments = 1'b1;
  if (keep_field == FLD_ETH_SRC) spec.eth_src = base.eth_src;
  if (keep_field == FLD_VLAN_PCP) spec.outer_tci[15:13] = base.outer_tci[15:13];
  if (keep_field == FLD_IP_TOS) spec.tos = base.tos;
  if (keep_field == FLD_FLAGS) spec.more_fragments = 1'b0;
  list.push_back(make_frame(1, spec));
endtask

task automatic enable_round(input int unsigned field, input int unsigned bank);
  inv_frame_spec_t base;
  inv_frame list[$];
  inv_key_t base_key;
  inv_key_t command_key;
  layout_key_t enabled;
  logic [LAYOUT_FIELDS-1:0] field_en;
  bit expect_hit[$];
  int unsigned expected_port[$];
  int unsigned single;
  int unsigned hits;
  int unsigned rule_id;
  inv_cmd_t cmd;
  inv_cmd_rec rec;

  // profile of the one field, any seed and prefix
  field_en = '0;
  field_en[field] = 1'b1;
  enabled = layout_enable_mask(field_en);
  cmd = blank_cmd(CMD_PROFILE_SET);
  cmd.bank = BANK_W'(bank);
  cmd.profile.field_en = field_en;
  cmd.profile.src_prefix = 8'(rng.below(129));
  cmd.profile.dst_prefix = 8'(rng.below(129));
  cmd.profile.seed = rng.next();
  u_host.run_expect(cmd, ST_OK, rec);

  // rule key unmasked, with random bits in every disabled field
  base = enable_base(field);
  base_key = key_of(base, 0);
  command_key = (base_key & enabled) | (rng.wide() & ~enabled);
  rule_id = alloc_rule();
  exact_insert(bank, command_key, rule_id, 100, forward_to(ENABLE_QUEUE + field), 0, rec);
  u_host.wait_done(rec, 5000);
  check(rec.done && rec.status == ST_OK, $sformatf(
        "field %0d rule insert: %s", field, rec.status.name()));

  // variants, each expected to hit when the enabled field is unchanged
  enable_variants(base, field, list);
  single = 0;
  hits   = 0;
  foreach (list[idx]) begin
    inv_key_t key;
    logic [LAYOUT_FIELDS-1:0] differ;
    key = parse_frame(list[idx].data, list[idx].port).key;
    differ = layout_differ(key, base_key);
    expect_hit.push_back(!differ[field]);
    if (differ == field_en) single++;
    if (!differ[field]) hits++;
    send_frame(list[idx]);
  end
  check(single >= ((field == FLD_FLAGS) ? 3 : 1) && hits >= 8, $sformatf(
        "field %0d: %0d variants differ in the field alone, %0d keep it", field, single, hits));
  drain();

  // hit or miss of every variant, in frame order per port
  begin
    inv_out_frame outs[2][$];
    int unsigned next_out[2];
    outs[0]  = u_tx0.frames;
    outs[1]  = u_tx1.frames;
    next_out = '{0, 0};
    foreach (list[idx]) begin
      int unsigned port;
      logic [TUSER_W-1:0] want;
      port = list[idx].port;
      want = expect_hit[idx] ? {1'b1, RULE_ID_W'(rule_id)} : '0;
      if (next_out[port] >= outs[port].size()) begin
        fail($sformatf("field %0d variant %0d: not on tx", field, idx));
        continue;
      end
      check(outs[port][next_out[port]].tuser == want, $sformatf(
            "field %0d variant %0d: tuser %h, %s expected (tuser %h)",
            field,
            idx,
            outs[port][next_out[port]].tuser,
            expect_hit[idx] ? "hit" : "miss",
            want
            ));
      next_out[port]++;
    end
  end
  settle();

  // the bank is emptied for the next profile
  cmd = blank_cmd(CMD_EXACT_DELETE);
  cmd.bank = BANK_W'(bank);
  cmd.key = base_key;
  u_host.run_expect(cmd, ST_OK, rec);
endtask

localparam int unsigned ETH_SRC_LOW = 424;

// A masked key whose CRC has the chosen bucket rows and random other bits,
// solved through the low 32 bits of eth_src. The profile enables eth_src,
// vlan_pcp, ip_tos and the flags.
function automatic inv_frame_spec_t pair_flow(input logic [31:0] seed, input logic [31:0] row_a,
                                              input logic [31:0] row_b);
  inv_frame_spec_t spec;
  layout_key_t enabled;
  layout_key_t masked;
  logic [31:0] origin;
  logic [31:0] target;
  logic [31:0] columns[32];
  logic [31:0] rows_mask;
  int unsigned rows;
  rows = row_bits();
  rows_mask = (32'h1 << rows) - 1;
  enabled = layout_enable_mask(15'b001_0010_0010_0010);
  spec = random_flow(0);
  spec.tags = 1;
  spec.outer_tpid = TPID_CTAG;
  spec.outer_tci = {3'(rng.next()), 1'b0, 12'(rng.next())};
  spec.tos = 8'(rng.next());
  spec.eth_src = {16'(rng.next()), 32'h0};
  masked = key_of(spec, 0) & enabled;
  origin = spec_crc(seed, masked);
  for (int col = 0; col < 32; col++) begin
    layout_key_t probe;
    probe = masked;
    probe[ETH_SRC_LOW+col] = 1'b1;
    columns[col] = spec_crc(seed, probe) ^ origin;
  end
  target = rng.next();
  target = (target & ~rows_mask & ~(rows_mask << 16)) | (row_a & rows_mask) |
      ((row_b & rows_mask) << 16);
  spec.eth_src[31:0] = inv_gf2_pkg::solve_gf2(columns, target ^ origin);
  return spec;
endfunction

task automatic pair_insert(input int unsigned bank, input inv_frame_spec_t spec,
                           input int unsigned rule_id, input inv_status_e status,
                           input string what);
  inv_cmd_rec rec;
  exact_insert(bank, key_of(spec, 0), rule_id, 300, forward_to(rule_id % 64), 0, rec);
  u_host.wait_done(rec, 5000);
  check(rec.done && rec.status == status, $sformatf(
        "bank %0d %s: %s, %s expected",
        bank,
        what,
        rec.done ? rec.status.name() : "no completion",
        status.name()
        ));
endtask

// Sixteen masked keys of one bucket pair fill both buckets and the stash,
// so a seventeenth completes FULL, while keys that differ from the pair in
// the top or bottom row bit of either half still insert.
task automatic pair_round(input int unsigned bank, input logic [31:0] seed);
  inv_frame_spec_t installed[$];
  inv_frame_spec_t refused;
  inv_frame_spec_t spec;
  layout_key_t enabled;
  layout_key_t seen[layout_key_t];
  logic [31:0] row_a;
  logic [31:0] row_b;
  logic [31:0] top;
  int unsigned rows;
  inv_cmd_t cmd;
  inv_cmd_rec rec;
  rows = row_bits();
  top = 32'h1 << (rows - 1);
  enabled = layout_enable_mask(15'b001_0010_0010_0010);

  cmd = blank_cmd(CMD_PROFILE_SET);
  cmd.bank = BANK_W'(bank);
  cmd.profile.field_en = 15'b001_0010_0010_0010;
  cmd.profile.src_prefix = 8'(rng.below(129));
  cmd.profile.dst_prefix = 8'(rng.below(129));
  cmd.profile.seed = seed;
  u_host.run_expect(cmd, ST_OK, rec);
  row_a = rng.next();
  row_b = rng.next();

  // the pair, filled
  while (installed.size() < PAIR_ENTRIES) begin
    layout_key_t masked;
    spec   = pair_flow(seed, row_a, row_b);
    masked = key_of(spec, 0) & enabled;
    if (seen.exists(masked)) continue;
    seen[masked] = masked;
    pair_insert(bank, spec, alloc_rule(), ST_OK, $sformatf("pair key %0d", installed.size()));
    installed.push_back(spec);
  end
  refused = pair_flow(seed, row_a, row_b);
  pair_insert(bank, refused, alloc_rule(), ST_FULL, "pair key 16, both buckets and stash full");

  // neighbours of the pair in each half
  spec = pair_flow(seed, row_a, row_b ^ top);
  pair_insert(bank, spec, alloc_rule(), ST_OK, "key of the top row bit of half B flipped");
  installed.push_back(spec);
  spec = pair_flow(seed, row_a ^ top, row_b);
  pair_insert(bank, spec, alloc_rule(), ST_OK, "key of the top row bit of half A flipped");
  installed.push_back(spec);
  spec = pair_flow(seed, row_a ^ 32'h1, row_b ^ 32'h1);
  pair_insert(bank, spec, alloc_rule(), ST_OK, "key of row bit 0 flipped in both halves");
  installed.push_back(spec);
  spec = pair_flow(seed, row_a, row_b);
  pair_insert(bank, spec, alloc_rule(), ST_FULL, "second key of the full pair");

  // a delete frees one place of the pair
  cmd = blank_cmd(CMD_EXACT_DELETE);
  cmd.bank = BANK_W'(bank);
  cmd.key = key_of(installed[0], 0);
  u_host.run_expect(cmd, ST_OK, rec);
  pair_insert(bank, refused, alloc_rule(), ST_OK, "refused pair key after a delete");
  installed[0] = refused;

  // every installed key hits, the refused one misses
  foreach (installed[idx]) send_frame(make_frame(idx % 2, installed[idx]));
  send_frame(make_frame(0, spec));
  settle();

  // bank emptied for the next round
  foreach (installed[idx]) begin
    cmd = blank_cmd(CMD_EXACT_DELETE);
    cmd.bank = BANK_W'(bank);
    cmd.key = key_of(installed[idx], 0);
    u_host.send(cmd, rec);
  end
  u_host.wait_all(100000);
endtask

task automatic test_spec_profile_hash();
  layout_key_t check_key;
  logic [31:0] seeds[4];
  int unsigned enable_fields[4];
  start_up();

  // the check value of the specification
  // in_port 1, eth_type 0x0800, ip_src ::ffff:10.0.0.1, ip_dst ::ffff:10.0.0.2,
  // UDP, ports 1234 and 80
  check_key = {
    256'h00010000000000000000000000000000000800000000000000000000000001ff,
    256'hfe1400000200000000000000000001fffe140000042200000002690028000000
  };
  check(spec_crc(32'h1234_5678, check_key) == 32'h3D14_8B04, $sformatf(
        "testbench CRC-32C of the check key %h", spec_crc(32'h1234_5678, check_key)));
  begin
    inv_frame_spec_t spec;
    spec         = default_spec();
    spec.eth_dst = '0;
    spec.eth_src = '0;
    spec.proto   = PROTO_UDP;
    spec.l4_src  = 16'd1234;
    spec.l4_dst  = 16'd80;
    check(key_of(spec, 1) == check_key, $sformatf(
          "model key of the check frame %h, check key %h", key_of(spec, 1), check_key));
  end

  // field enables
  enable_fields = '{FLD_ETH_SRC, FLD_VLAN_PCP, FLD_IP_TOS, FLD_FLAGS};
  foreach (enable_fields[idx]) enable_round(enable_fields[idx], idx % NUM_BANKS);

  // bucket pairs, FULL accepted by the model and required by the rounds
  model.full_percent = 0;
  seeds = '{32'h1234_5678, 32'h0, 32'hFFFF_FFFF, rng.next()};
  foreach (seeds[idx]) pair_round((idx + 1) % NUM_BANKS, seeds[idx]);
  model.full_percent = 90;
endtask

// =============================================================================
// spec_checksums
// =============================================================================
// Received frames carry wrong IPv4 header and TCP or UDP checksums and take
// every kind of rewrite. The error of each checksum, the correct value less
// the one carried in ones' complement (mod 0xFFFF), is recomputed from
// scratch on rx and on tx and must not change. Other frames have a port
// rewrite solved so that the incremental update gives 0x0000.
localparam int unsigned EDIT_KINDS = 11;
localparam int unsigned ERROR_COPIES = 3;

function automatic int unsigned ones_residue(input logic [15:0] value);
  /* verilator no_inline_task */
  return (value == 16'hFFFF) ? 0 : int'(value);
endfunction

// correct less carried, 0 to 0xFFFE
function automatic int unsigned checksum_error(input logic [15:0] correct,
                                               input logic [15:0] carried);
  /* verilator no_inline_task */
  return (ones_residue(correct) + 32'hFFFF - ones_residue(carried)) % 32'hFFFF;
endfunction

// The tags are removed before a frame is parsed for its checksums, because
// a push can leave three, which the parser does not pass.
function automatic byte_q_t untagged(input byte_q_t data);
  /* verilator no_inline_task */
  byte_q_t bare;
  bare = data;
  while (bare.size() > 16) begin
    logic [15:0] type_field;
    type_field = get16(bare, 12);
    if (type_field != TPID_CTAG && type_field != TPID_STAG) break;
    for (int idx = 0; idx < 4; idx++) bare.delete(12);
  end
  return bare;
endfunction

// checksum errors of a frame: IPv4 header, then TCP or UDP, -1 when absent
function automatic void frame_errors(input byte_q_t frame_data, output int ip_error,
                                     output int l4_error);
  /* verilator no_inline_task */
  inv_parse_t parsed;
  byte_q_t data;
  int ip;
  int l4;
  int segment;
  int at;
  data = untagged(frame_data);
  parsed = parse_frame(data, 0);
  ip_error = -1;
  l4_error = -1;
  if (!parsed.ipv4) return;
  ip = parsed.l3_offset;
  ip_error = int'(
      checksum_error(ipv4_header_checksum(data, ip, parsed.ip_header_bytes), get16(data, ip + 10)));
  if (!parsed.l4_ports || parsed.key.flags.ip_fragment) return;
  l4 = parsed.l4_offset;
  segment = parsed.ip_total_len - parsed.ip_header_bytes;
  at = l4 + ((parsed.key.ip_proto == PROTO_TCP) ? 16 : 6);
  l4_error = int'(checksum_error(l4_checksum(data, ip, l4, segment, at), get16(data, at)));
endfunction

// a carried value whose error is not zero, never 0x0000 for UDP
function automatic logic [15:0] wrong_checksum(input logic [15:0] correct);
  logic [15:0] value;
  forever begin
    value = 16'(rng.next());
    if (value != 16'h0 && ones_residue(value) != ones_residue(correct)) return value;
  end
endfunction

function automatic inv_action_t edit_action(input int unsigned kind);
  inv_action_t action;
  action = forward_to(60 + kind);
  action.vlan_tci = 16'(rng.next());
  action.eth_src = {16'h0200, rng.next()};
  action.eth_dst = {16'h0200, rng.next()};
  action.ip_src = rng.next();
  action.ip_dst = rng.next();
  action.dscp = 6'(rng.next());
  action.l4_src = 16'(rng.next());
  action.l4_dst = 16'(rng.next());
  case (kind)
    0: action.vlan_op = VLAN_SET;
    1: action.vlan_op = VLAN_PUSH;
    2: action.vlan_op = VLAN_POP;
    3: {action.set_eth_src, action.set_eth_dst} = 2'b11;
    4: action.set_ip_src = 1'b1;
    5: action.set_ip_dst = 1'b1;
    6: action.set_dscp = 1'b1;
    7: action.set_l4_src = 1'b1;
    8: action.set_l4_dst = 1'b1;
    9: action.dec_ttl = 1'b1;
    default: begin
      action.vlan_op = rng.chance(50) ? VLAN_PUSH : VLAN_POP;
      {action.set_eth_src, action.set_eth_dst, action.set_ip_src, action.set_ip_dst} = 4'hF;
      {action.set_dscp, action.set_l4_src, action.set_l4_dst, action.dec_ttl} = 4'hF;
    end
  endcase
  return action;
endfunction

// IPv4 flow of either transport, tagged where the edit needs it, with L4
// ports in the second beat on some flows
function automatic inv_frame_spec_t checksum_flow(input bit udp, input int unsigned kind);
  inv_frame_spec_t spec;
  spec = random_flow(0);
  spec.proto = udp ? PROTO_UDP : PROTO_TCP;
  spec.ttl = 8'(2 + rng.below(250));
  spec.tags = (kind == 0 || kind == 2) ? 1 + rng.below(2) : rng.below(3);
  spec.outer_tci = 16'(rng.next());
  spec.inner_tci = 16'(rng.next());
  spec.ip_options = rng.chance(40) ? 4 * int'(rng.range(6, 10)) : 0;
  spec.length = int'(rng.range(60, 200));
  return spec;
endfunction

// frame copies: IPv4 header wrong, L4 wrong, both wrong
function automatic inv_frame checksum_copy(input inv_frame_spec_t spec, input int unsigned copy);
  inv_frame frame;
  inv_parse_t parsed;
  int at;
  frame  = make_frame(0, spec);
  parsed = parse_frame(frame.data, 0);
  if (copy != 1) begin
    at = parsed.l3_offset + 10;
    put16(frame.data, at, wrong_checksum(get16(frame.data, at)));
  end
  if (copy != 0) begin
    at = parsed.l4_offset + ((spec.proto == PROTO_TCP) ? 16 : 6);
    put16(frame.data, at, wrong_checksum(get16(frame.data, at)));
  end
  return frame;
endfunction

task automatic check_same_errors(input inv_frame sent[$], input string what);
  inv_out_frame outs[$];
  outs = u_tx0.frames;
  check(outs.size() == sent.size(), $sformatf(
        "%s: %0d frames on tx, %0d sent", what, outs.size(), sent.size()));
  foreach (sent[idx]) begin
    int ip_in;
    int l4_in;
    int ip_out;
    int l4_out;
    if (idx >= outs.size()) break;
    frame_errors(sent[idx].data, ip_in, l4_in);
    frame_errors(outs[idx].data, ip_out, l4_out);
    check(ip_in == ip_out && l4_in == l4_out, $sformatf(
          "%s frame %0d: checksum errors %0d and %0d on rx, %0d and %0d on tx",
          what,
          sent[idx].id,
          ip_in,
          l4_in,
          ip_out,
          l4_out
          ));
  end
endtask

// the L4 port rewrite whose incremental update gives 0x0000, after the
// address rewrites of the action
function automatic inv_action_t zero_sum_action(input byte_q_t data, input bit with_addresses);
  inv_action_t action;
  inv_parse_t parsed;
  logic [15:0] check_value;
  logic [15:0] old_port;
  int at;
  parsed = parse_frame(data, 0);
  action = forward_to(80);
  at = parsed.l4_offset + ((parsed.key.ip_proto == PROTO_TCP) ? 16 : 6);
  check_value = get16(data, at);
  if (with_addresses) begin
    action.set_ip_src = 1'b1;
    action.ip_src = rng.next();
    action.set_ip_dst = 1'b1;
    action.ip_dst = rng.next();
    action.dec_ttl = 1'b1;
    action.vlan_op = VLAN_PUSH;
    action.vlan_tci = 16'(rng.next());
    check_value = checksum_update(check_value, parsed.key.ip_src[31:16], action.ip_src[31:16]);
    check_value = checksum_update(check_value, parsed.key.ip_src[15:0], action.ip_src[15:0]);
    check_value = checksum_update(check_value, parsed.key.ip_dst[31:16], action.ip_dst[31:16]);
    check_value = checksum_update(check_value, parsed.key.ip_dst[15:0], action.ip_dst[15:0]);
  end
  old_port = with_addresses ? parsed.key.l4_src : parsed.key.l4_dst;
  // ~HC + ~m + m' must be 0xFFFF in ones' complement
  begin
    logic [15:0] partial;
    logic [15:0] port;
    partial = sum_fold(sum_add({16'h0, ~check_value}, ~old_port));
    port = ~partial;
    if (with_addresses) begin
      action.set_l4_src = 1'b1;
      action.l4_src = port;
    end else begin
      action.set_l4_dst = 1'b1;
      action.l4_dst = port;
    end
    check(checksum_update(check_value, old_port, port) == 16'h0,
          "solved port rewrite does not give a checksum of 0x0000");
  end
  return action;
endfunction

task automatic test_spec_checksums();
  inv_frame   sent[$];
  inv_cmd_rec rec;
  start_up();

  // every edit kind on TCP and UDP, with wrong received checksums
  for (int kind = 0; kind < int'(EDIT_KINDS); kind++) begin
    for (int udp = 0; udp < 2; udp++) begin
      inv_frame_spec_t spec;
      inv_action_t action;
      spec   = checksum_flow(udp, kind);
      action = edit_action(kind);
      tcam_write(alloc_slot(), key_of(spec, 0), full_mask(), alloc_rule(), 10, action, 1'b0, 0,
                 rec);
      for (int copy = 0; copy < int'(ERROR_COPIES); copy++)
      sent.push_back(checksum_copy(spec, copy));
    end
  end
  u_host.wait_all(100000);
  foreach (sent[idx]) begin
    sent[idx].gap = 4;
    send_frame(sent[idx]);
  end
  drain();
  check_same_errors(sent, "wrong received checksums");
  settle();

  // a computed UDP checksum of 0x0000 leaves as 0xFFFF, a TCP one as 0x0000
  for (int round = 0; round < 2; round++) begin
    inv_frame zero[$];
    logic [15:0] want[$];
    int unsigned slots[$];
    sent.delete();
    for (int idx = 0; idx < 6; idx++) begin
      inv_frame_spec_t spec;
      inv_frame frame;
      inv_action_t action;
      int unsigned slot;
      bit udp;
      udp = (idx != 5);
      spec = checksum_flow(udp, 7);
      frame = make_frame(0, spec);
      action = zero_sum_action(frame.data, idx % 2 == 1);
      slot = alloc_slot();
      slots.push_back(slot);
      tcam_write(slot, parse_frame(frame.data, 0).key, full_mask(), alloc_rule(), 10, action, 1'b0,
                 0, rec);
      zero.push_back(frame);
      want.push_back(udp ? 16'hFFFF : 16'h0000);
    end
    u_host.wait_all(100000);
    foreach (zero[idx]) begin
      zero[idx].gap = 4;
      send_frame(zero[idx]);
    end
    drain();
    check(u_tx0.frames.size() == zero.size(), $sformatf(
          "zero sum frames: %0d on tx, %0d sent", u_tx0.frames.size(), zero.size()));
    foreach (zero[idx]) begin
      inv_parse_t parsed;
      byte_q_t data;
      int at;
      if (idx >= u_tx0.frames.size()) break;
      data = untagged(u_tx0.frames[idx].data);
      parsed = parse_frame(data, 0);
      at = parsed.l4_offset + ((parsed.key.ip_proto == PROTO_TCP) ? 16 : 6);
      check(parsed.l4_ports && get16(data, at) == want[idx], $sformatf(
            "zero sum frame %0d (%s): checksum %h on tx, %h expected",
            zero[idx].id,
            (parsed.key.ip_proto == PROTO_TCP) ? "TCP" : "UDP",
            get16(
                data, at
            ),
            want[idx]
            ));
    end
    settle();
    foreach (slots[idx]) begin
      inv_cmd_t cmd;
      cmd = blank_cmd(CMD_TCAM_DELETE);
      cmd.slot = TSLOT_W'(slots[idx]);
      u_host.send(cmd, rec);
    end
    u_host.wait_all(100000);
  end
endtask

// =============================================================================
// spec_output_fifo
// =============================================================================
// With the sink held off, an output FIFO is filled with cut-through frames
// to a chosen room, then frames that need one beat more than the room and
// exactly the room arrive. A store-and-forward frame needs its reservation
// whatever its length, and a push one beat more than its received length.
localparam int unsigned OUT_FIFO_BEATS = 512;
localparam int unsigned STORE_RESERVE = 145;
localparam int unsigned FILL_BEATS_MAX = CUT_SPAN + 1;
localparam int unsigned PUSH_QUEUE = 70;
localparam int unsigned STORE_SPAN = 40;

typedef struct {
  inv_frame frame;
  bit       admit;
  int       out_length;
} fifo_probe_t;

// cut-through frame of a given number of beats, beats back to back
function automatic inv_frame beats_frame(input int unsigned port, input int unsigned beats);
  inv_frame_spec_t spec;
  int unsigned length;
  spec = random_flow(0);
  length = 64 * (beats - 1) + 1 + rng.below(64);
  spec.length = (length < 60) ? 60 : int'(length);
  return make_frame(port, spec);
endfunction

// A frame whose last beat comes span cycles after its first and every beat
// within rule 1 of the stream rules. It takes the shortest length whose
// last beat may come that late (0.036 cycles a byte past the first beat),
// and its other beats come back to back.
function automatic inv_frame spread_frame(input int unsigned port, input int unsigned span);
  inv_frame_spec_t spec;
  inv_frame frame;
  int unsigned length;
  length = KEEP_W + 1;
  while (((length - KEEP_W) * 36 + 999) / 1000 < span) length++;
  spec = random_flow(0);
  spec.length = int'(length);
  frame = make_frame(port, spec);
  for (int beat = 1; beat < int'(frame.beats()) - 1; beat++) frame.beat_at.push_back(beat);
  frame.beat_at.push_back(span);
  return frame;
endfunction

// a frame whose last beat comes after the cut-through span
function automatic inv_frame store_frame(input int unsigned port);
  return spread_frame(port, STORE_SPAN);
endfunction

task automatic fifo_case(input int unsigned port, input int unsigned room,
                         input fifo_probe_t probes[$], input string what);
  logic [31:0] start_counts[NUM_COUNTERS];
  logic [31:0] end_counts[NUM_COUNTERS];
  int unsigned fill;
  int unsigned drops;
  int expected_lengths[$];
  inv_out_frame outs[$];
  allow_out_full[port] = 1'b1;
  u_host.read_counters(port, start_counts);
  if (port == 0) u_tx0.set_ready_percent(0);
  else u_tx1.set_ready_percent(0);

  // fill to the room, then the probes
  fill = OUT_FIFO_BEATS - room;
  while (fill != 0) begin
    int unsigned beats;
    inv_frame frame;
    beats = (fill > FILL_BEATS_MAX) ? FILL_BEATS_MAX : fill;
    frame = beats_frame(port, beats);
    send_frame(frame);
    expected_lengths.push_back(frame.data.size());
    fill -= beats;
  end
  drops = 0;
  foreach (probes[idx]) begin
    send_frame(probes[idx].frame);
    if (probes[idx].admit) expected_lengths.push_back(probes[idx].out_length);
    else drops++;
  end
  wait_sources();
  repeat (200) @(posedge clk);

  // drops counted while the sink is still held off
  u_host.read_counters(port, end_counts);
  check(end_counts[C_OUT_FULL] - start_counts[C_OUT_FULL] == drops, $sformatf(
        "port %0d %s: DROP_OUT_FULL rose by %0d, %0d expected",
        port,
        what,
        end_counts[C_OUT_FULL] - start_counts[C_OUT_FULL],
        drops
        ));
  drain();
  outs = (port == 0) ? u_tx0.frames : u_tx1.frames;
  check(outs.size() == expected_lengths.size(), $sformatf(
        "port %0d %s: %0d frames on tx, %0d expected",
        port,
        what,
        outs.size(),
        expected_lengths.size()
        ));
  foreach (expected_lengths[idx]) begin
    if (idx >= outs.size()) break;
    check(outs[idx].data.size() == expected_lengths[idx], $sformatf(
          "port %0d %s: tx frame %0d of %0d bytes, %0d expected",
          port,
          what,
          idx,
          outs[idx].data.size(),
          expected_lengths[idx]
          ));
  end
  settle();
  allow_out_full[port] = 1'b0;
endtask

function automatic fifo_probe_t probe_of(input inv_frame frame, input bit admit,
                                         input int out_length = -1);
  fifo_probe_t probe;
  probe.frame = frame;
  probe.admit = admit;
  probe.out_length = (out_length < 0) ? frame.data.size() : out_length;
  return probe;
endfunction

// Store-and-forward frames of several spans with the sink ready: the first
// beat leaves only after the last beat came in, and never before the
// cut-through time. Copies ending with a MAC error never leave. Every beat
// comes within rule 1 of the stream rules.
task automatic store_latency();
  int unsigned spans[$];
  inv_frame list[$];
  longint worst;
  longint least;
  spans = '{CUT_SPAN + 1, CUT_SPAN + 2, 45, 60, 100, 200};
  check_latency = 1'b1;
  foreach (spans[idx]) begin
    for (int error = 0; error < 2; error++) begin
      inv_frame frame;
      frame = spread_frame(0, spans[idx]);
      frame.mac_error = error;
      frame.gap = 100;
      send_frame(frame);
      if (!error) list.push_back(frame);
    end
  end

  // long frames back to back, 40 beats and the largest frame
  for (int idx = 0; idx < 2; idx++) begin
    for (int error = 0; error < 2; error++) begin
      inv_frame_spec_t spec;
      inv_frame frame;
      spec = random_flow(0);
      spec.length = (idx == 0) ? 40 * 64 : FRAME_MAX_BYTES;
      frame = make_frame(0, spec);
      frame.mac_error = error;
      frame.gap = 100;
      send_frame(frame);
      if (!error) list.push_back(frame);
    end
  end

  // a frame at the span limit is still cut through
  begin
    inv_frame frame;
    frame = spread_frame(0, CUT_SPAN);
    frame.gap = 100;
    send_frame(frame);
    list.push_back(frame);
  end
  drain();
  check(u_tx0.frames.size() == list.size(), $sformatf(
        "store-and-forward: %0d frames on tx, %0d without MAC error sent",
        u_tx0.frames.size(),
        list.size()
        ));
  worst = 0;
  least = 1 << 30;
  foreach (list[idx]) begin
    longint first_out;
    longint bound;
    if (idx >= u_tx0.frames.size()) break;
    if (list[idx].last_cycle - list[idx].first_cycle <= CUT_SPAN) continue;
    first_out = u_tx0.frames[idx].first_cycle;
    bound = list[idx].first_cycle + PASS_LATENCY;
    if (list[idx].last_cycle + 1 > bound) bound = list[idx].last_cycle + 1;
    check(first_out >= bound, $sformatf(
          "store-and-forward frame %0d in at %0d, last beat at %0d: first tx beat at %0d",
          list[idx].id,
          list[idx].first_cycle,
          list[idx].last_cycle,
          first_out
          ));
    if (first_out - list[idx].last_cycle > worst) worst = first_out - list[idx].last_cycle;
    if (first_out - list[idx].last_cycle < least) least = first_out - list[idx].last_cycle;
  end
  note($sformatf(
       "store-and-forward: first tx beat %0d to %0d cycles after the last rx beat", least, worst));
  settle();
  check_latency = 1'b0;
endtask

// Port 0 takes a 60-byte frame in every cycle, all hitting one rule, so
// hits outrun the counters and discard operations pile up. Keys that are
// not looked up leave cycles to table updates, so an insert completes
// while the overload goes on, and the count of waiting operations stays
// bounded, so frames are on time soon after it.
localparam int unsigned DISCARD_FRAMES = 4000;
localparam int unsigned RECOVER_CYCLES = 500;
localparam int unsigned RECOVER_FRAMES = 100;

task automatic discard_overload();
  flow_t flow;
  inv_frame_spec_t spec;
  inv_cmd_rec rec;
  longint start;
  int unsigned left_at_done;
  logic [31:0] start_counts[NUM_COUNTERS];
  logic [31:0] end_counts[NUM_COUNTERS];
  setup_profiles();
  add_flow_rule(random_flow(0), 0, forward_to(5), 100, flow);
  u_host.wait_done(flow.rec, 5000);
  allow_late[0] = 1'b1;
  for (int idx = 0; idx < int'(DISCARD_FRAMES); idx++) begin
    inv_frame frame;
    spec = flow.spec;
    spec.length = 60;
    frame = make_frame(0, spec);
    frame.burst = 1'b1;
    send_frame(frame);
  end
  start = cycle;
  while (cycle < start + 600) @(posedge clk);
  exact_insert(1, key_of(random_flow(0), 0), alloc_rule(), 100, forward_to(6), 0, rec);
  u_host.wait_done(rec, 20000);
  left_at_done = u_rx0.pending.size();
  check(rec.done && rec.status == ST_OK && left_at_done > 0, $sformatf(
        "insert during the overload: %s, %0d overload frames still to come at its completion",
        rec.done ? rec.status.name() : "no completion",
        left_at_done
        ));
  note(
      $sformatf(
      "insert under overload took %0d cycles, %0d frames still to come", rec.latency(), left_at_done
      ));

  // The operations still waiting drain soon after the overload, so frames
  // within line rate are on time again. The specification says only "a few
  // cycles", and RECOVER_CYCLES is chosen here.
  wait_sources();
  repeat (RECOVER_CYCLES) @(posedge clk);
  u_host.read_counters(0, start_counts);
  for (int idx = 0; idx < int'(RECOVER_FRAMES); idx++) begin
    spec = flow.spec;
    spec.length = 60 + int'(rng.below(200));
    send_frame(make_frame(0, spec));
  end
  wait_sources();
  repeat (100) @(posedge clk);
  u_host.read_counters(0, end_counts);
  check(end_counts[C_LATE] == start_counts[C_LATE] && end_counts[C_LATE] != 0, $sformatf(
        "DROP_LATE %0d after the overload, %0d after %0d frames within line rate",
        start_counts[C_LATE],
        end_counts[C_LATE],
        RECOVER_FRAMES
        ));
  settle();
  allow_late[0] = 1'b0;
  check_stats(flow.rule_id);
endtask

task automatic test_spec_output_fifo();
  fifo_probe_t probes[$];
  flow_t push_flow;
  inv_action_t push;
  int unsigned room;
  start_up();

  // a ternary rule pushing a tag on its flow
  push = forward_to(PUSH_QUEUE);
  push.vlan_op = VLAN_PUSH;
  push.vlan_tci = 16'(rng.next());
  push_flow.spec = random_flow(0);
  push_flow.spec.length = 60;
  push_flow.rule_id = alloc_rule();
  tcam_write(alloc_slot(), key_of(push_flow.spec, 0), full_mask(), push_flow.rule_id, 10, push,
             1'b0, 0, push_flow.rec);
  u_host.wait_all(10000);

  // cut-through room on both ports
  for (int port = 0; port < 2; port++) begin
    room = 2 + rng.below(FILL_BEATS_MAX - 2);
    probes.delete();
    probes.push_back(probe_of(beats_frame(port, room + 1), 1'b0));
    probes.push_back(probe_of(beats_frame(port, room), 1'b1));
    probes.push_back(probe_of(beats_frame(port, 1), 1'b0));
    fifo_case(port, room, probes, $sformatf("room of %0d beats", room));
  end

  // a push needs one beat more than the received length
  probes.delete();
  probes.push_back(probe_of(make_frame(0, push_flow.spec), 1'b0));
  probes.push_back(probe_of(beats_frame(0, 1), 1'b1));
  fifo_case(0, 1, probes, "push into one beat of room");
  probes.delete();
  probes.push_back(probe_of(make_frame(0, push_flow.spec), 1'b1, 64));
  fifo_case(0, 2, probes, "push into two beats of room");

  // store-and-forward reservation
  probes.delete();
  probes.push_back(probe_of(store_frame(1), 1'b0));
  probes.push_back(probe_of(beats_frame(1, FILL_BEATS_MAX), 1'b1));
  fifo_case(1, STORE_RESERVE - 1, probes, "store-and-forward one beat short");
  probes.delete();
  probes.push_back(probe_of(store_frame(1), 1'b1));
  fifo_case(1, STORE_RESERVE, probes, "store-and-forward with its reservation");

  store_latency();
  discard_overload();
endtask
