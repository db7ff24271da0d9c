// =============================================================================
// inv_model_pkg.sv : transaction-level reference model
// =============================================================================

package inv_model_pkg;

  import inv_pkg::*;

  // ===========================================================================
  // Basic types
  // ===========================================================================

  // Functions marked no_inline_task are compiled once rather than at every
  // call, which keeps the testbench build time down.
  typedef bit [7:0] byte_q_t[$];

  localparam int unsigned VER_LIVE = 32'hFFFF_FFFF;

  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88A8;
  localparam logic [15:0] ETYPE_IPV4 = 16'h0800;
  localparam logic [7:0] PROTO_ICMP = 8'd1;
  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] PROTO_UDP = 8'd17;
  localparam int unsigned MAX_TAGS = 2;
  localparam int unsigned EXC_BYTES = 128;
  localparam logic [95:0] IPV4_MAPPED = 96'h0000_0000_0000_0000_0000_FFFF;
  localparam int unsigned WIRE_EXTRA = 24;

  // EXACT_INSERT posts its completion within INSERT_BOUND cycles of its
  // doorbell response, so inserts that far apart leave at most
  // INSERT_BACKLOG commands queued or executing
  localparam int unsigned INSERT_BOUND = 500;
  localparam int unsigned INSERT_BACKLOG = 2;

  // a hit is counted at most COUNT_LAG cycles after it leaves the block
  localparam int unsigned COUNT_LAG = 64;

  // Limits of the specification, written out here rather than taken from
  // the RTL package, so that a changed design constant fails the tests
  localparam int unsigned FRAME_MIN_BYTES = 60;
  localparam int unsigned FRAME_MAX_BYTES = 9216;
  localparam int unsigned RESULT_CYCLES   = 21;
  localparam int unsigned BUCKET_SLOTS    = 4;
  localparam int unsigned STASH_SLOTS     = 8;

  // ID register of release 1.0: block "INV", major 1, minor 0
  localparam logic [31:0] ID_READ = {24'h494E56, 4'd1, 4'd0};

  // ===========================================================================
  // Random numbers on a fixed seed
  // ===========================================================================

  // xorshift32, so every stream is reproducible whatever the thread order
  class inv_rng;
    bit [31:0] state;

    function new(bit [31:0] seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
    endfunction

    function bit [31:0] next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    // value in [0, limit)
    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function bit [KEY_W-1:0] wide();
      bit [KEY_W-1:0] value;
      for (int word = 0; word < KEY_W / 32; word++) value[word*32+:32] = next();
      return value;
    endfunction
  endclass

  // Every stream keeps its committed seed unless +seed=N is given, which
  // moves all streams of a run together to another fixed seed.
  function automatic bit [31:0] stream_seed(bit [31:0] base);
    int unsigned offset;
    if (!$value$plusargs("seed=%d", offset)) offset = 0;
    return base ^ (offset * 32'h9E37_79B9);
  endfunction

  // ===========================================================================
  // Key layout, profile masks and bucket hash
  // ===========================================================================

  // Written from the key table and the hash definition of the
  // specification, not from the shared package, so that the self-check
  // below compares two independent readings.
  localparam int unsigned SPEC_KEY_BITS   = 512;
  localparam int unsigned SPEC_FIELDS     = 15;
  localparam int unsigned SPEC_ADDR_BITS  = 128;
  localparam int unsigned SPEC_MAX_PREFIX = 128;
  localparam int unsigned SPEC_RESERVED   = 15;
  localparam bit [31:0]   SPEC_CRC_POLY   = 32'h82F6_3B78;

  typedef bit [SPEC_KEY_BITS-1:0] spec_key_t;

  // bit span of a field number of the field-enable map, {msb, lsb}
  function automatic bit [17:0] field_span(input int unsigned field);
    case (field)
      0:       return {9'd511, 9'd496};  // in_port
      13:      return {9'd495, 9'd472};  // tun_vni
      1:       return {9'd471, 9'd424};  // eth_src
      2:       return {9'd423, 9'd376};  // eth_dst
      3:       return {9'd375, 9'd360};  // eth_type
      4:       return {9'd359, 9'd348};  // vlan_id
      5:       return {9'd347, 9'd345};  // vlan_pcp
      6:       return {9'd344, 9'd217};  // ip_src
      7:       return {9'd216, 9'd89};   // ip_dst
      8:       return {9'd88, 9'd81};    // ip_proto
      9:       return {9'd80, 9'd75};    // ip_tos
      14:      return {9'd74, 9'd55};    // ip_label
      10:      return {9'd54, 9'd39};    // l4_src
      11:      return {9'd38, 9'd23};    // l4_dst
      12:      return {9'd22, 9'd15};    // flags
      default: return {9'd14, 9'd0};    // reserved
    endcase
  endfunction

  function automatic spec_key_t put_field(input spec_key_t key, input int unsigned field,
                                          input bit [SPEC_ADDR_BITS-1:0] value);
    int unsigned msb;
    int unsigned lsb;
    msb = int'(field_span(field) >> 9);
    lsb = int'(field_span(field) & 18'h1FF);
    for (int unsigned bit_idx = lsb; bit_idx <= msb; bit_idx++) key[bit_idx] = value[bit_idx-lsb];
    return key;
  endfunction

  // ::ffff:a.b.c.d
  function automatic bit [SPEC_ADDR_BITS-1:0] ipv4_mapped(input bit [31:0] address);
    return {80'h0, 16'hFFFF, address};
  endfunction

  // every bit of an enabled field, the addresses cut to their leading
  // prefix bits; a prefix above 128 is refused by PROFILE_SET
  function automatic spec_key_t spec_mask(input bit [SPEC_FIELDS-1:0] field_en,
                                          input int unsigned src_prefix,
                                          input int unsigned dst_prefix);
    /* verilator no_inline_task */
    spec_key_t mask;
    mask = '0;
    for (int unsigned field = 0; field < SPEC_FIELDS; field++) begin
      int unsigned msb;
      int unsigned lsb;
      int unsigned keep;
      if (!field_en[field]) continue;
      msb = int'(field_span(field) >> 9);
      lsb = int'(field_span(field) & 18'h1FF);
      keep = msb - lsb + 1;
      if (field == 6) keep = (src_prefix > SPEC_MAX_PREFIX) ? SPEC_MAX_PREFIX : src_prefix;
      if (field == 7) keep = (dst_prefix > SPEC_MAX_PREFIX) ? SPEC_MAX_PREFIX : dst_prefix;
      for (int unsigned count = 0; count < keep; count++) mask[msb-count] = 1'b1;
    end
    return mask;
  endfunction

  function automatic inv_key_t spec_profile_mask(input inv_profile_t profile);
    /* verilator no_inline_task */
    return inv_key_t'(spec_mask(SPEC_FIELDS'(profile.field_en), int'(profile.src_prefix),
                                int'(profile.dst_prefix)));
  endfunction

  // CRC-32C from the seed, key bit 511 first, no final inversion
  function automatic bit [31:0] spec_crc32c(input bit [31:0] seed, input spec_key_t key);
    /* verilator no_inline_task */
    bit [31:0] crc;
    crc = seed;
    for (int bit_idx = SPEC_KEY_BITS - 1; bit_idx >= 0; bit_idx--) begin
      crc = (crc >> 1) ^ ((crc[0] ^ key[bit_idx]) ? SPEC_CRC_POLY : 32'h0);
    end
    return crc;
  endfunction

  function automatic int unsigned spec_row_bits(input int unsigned bank_entries);
    return $clog2(bank_entries / 8);
  endfunction

  function automatic int unsigned spec_bucket_a(input bit [31:0] crc,
                                                input int unsigned bank_entries);
    return int'(crc & ((32'd1 << spec_row_bits(bank_entries)) - 1));
  endfunction

  function automatic int unsigned spec_bucket_b(input bit [31:0] crc,
                                                input int unsigned bank_entries);
    return int'((crc >> 16) & ((32'd1 << spec_row_bits(bank_entries)) - 1));
  endfunction

  // check value of the specification: in_port 1, IPv4, ::ffff:10.0.0.1 to
  // ::ffff:10.0.0.2, UDP 1234 to 80
  function automatic spec_key_t spec_check_key();
    spec_key_t key;
    key = '0;
    key = put_field(key, 0, 128'd1);
    key = put_field(key, 3, 128'h0800);
    key = put_field(key, 6, ipv4_mapped(32'h0A00_0001));
    key = put_field(key, 7, ipv4_mapped(32'h0A00_0002));
    key = put_field(key, 8, 128'd17);
    key = put_field(key, 10, 128'd1234);
    key = put_field(key, 11, 128'd80);
    return key;
  endfunction

  // The model's key layout, mask and hash against the check value of the
  // specification, and the shared package against the model. Returns the
  // number of checks and appends a line per fault.
  function automatic int unsigned spec_self_check(ref string faults[$]);
    int unsigned count;
    spec_key_t key;
    inv_key_t packed_key;
    bit [31:0] crc;
    inv_rng rng;
    int unsigned prefixes[6];
    prefixes = '{0, 1, 64, 96, 127, 128};
    count = 0;

    // check value
    key = spec_check_key();
    crc = spec_crc32c(32'h1234_5678, key);
    count++;
    if (crc != 32'h3D14_8B04 || spec_bucket_a(crc, 8192) != 'h304 ||
        spec_bucket_b(crc, 8192) != 'h114) begin
      faults.push_back($sformatf("model hash of the check key: crc %h buckets %h %h", crc,
                                 spec_bucket_a(crc, 8192), spec_bucket_b(crc, 8192)));
    end

    // package layout and hash against the model
    packed_key = '0;
    packed_key.in_port = 16'd1;
    packed_key.eth_type = 16'h0800;
    packed_key.ip_src = {inv_pkg::IPV4_MAPPED_PREFIX, 32'h0A00_0001};
    packed_key.ip_dst = {inv_pkg::IPV4_MAPPED_PREFIX, 32'h0A00_0002};
    packed_key.ip_proto = 8'd17;
    packed_key.l4_src = 16'd1234;
    packed_key.l4_dst = 16'd80;
    count++;
    if (spec_key_t'(packed_key) != key) begin
      faults.push_back($sformatf("package key layout: %h, model %h", packed_key, key));
    end
    count++;
    if (inv_pkg::crc32c_key(32'h1234_5678, packed_key) != crc ||
        (inv_pkg::crc32c_key_upper(32'h1234_5678, packed_key[511:256]) ^
         inv_pkg::crc32c_key_lower(packed_key[255:0])) != crc) begin
      faults.push_back("package CRC of the check key differs from the model's");
    end

    // random keys and seeds, both hash forms of the package
    rng = new(32'h5EC0_0001);
    for (int trial = 0; trial < 64; trial++) begin
      spec_key_t value;
      bit [31:0] seed;
      bit [31:0] want;
      for (int word = 0; word < SPEC_KEY_BITS / 32; word++) value[word*32+:32] = rng.next();
      seed = rng.next();
      want = spec_crc32c(seed, value);
      count++;
      if (inv_pkg::crc32c_key(seed, inv_key_t'(value)) != want ||
          (inv_pkg::crc32c_key_upper(seed, value[511:256]) ^
           inv_pkg::crc32c_key_lower(value[255:0])) != want ||
          int'(inv_pkg::bucket_a(want, spec_row_bits(1024))) != spec_bucket_a(want, 1024) ||
          int'(inv_pkg::bucket_b(want, spec_row_bits(16384))) != spec_bucket_b(want, 16384)) begin
        faults.push_back($sformatf("package hash of key %h seed %h differs from the model's",
                                   value, seed));
      end
    end

    // one field at a time, then prefixes on both addresses
    for (int unsigned field = 0; field < SPEC_FIELDS; field++) begin
      inv_profile_t profile;
      profile = '0;
      profile.field_en[field] = 1'b1;
      profile.src_prefix = 8'd128;
      profile.dst_prefix = 8'd128;
      count++;
      if (inv_pkg::profile_mask(profile) != spec_profile_mask(profile)) begin
        faults.push_back($sformatf("package mask of field %0d: %h, model %h", field,
                                   inv_pkg::profile_mask(profile), spec_profile_mask(profile)));
      end
    end
    foreach (prefixes[src]) begin
      foreach (prefixes[dst]) begin
        inv_profile_t profile;
        profile = '0;
        profile.field_en = '1;
        profile.src_prefix = 8'(prefixes[src]);
        profile.dst_prefix = 8'(prefixes[dst]);
        count++;
        if (inv_pkg::profile_mask(profile) != spec_profile_mask(profile)) begin
          faults.push_back($sformatf("package mask with prefixes %0d and %0d: %h, model %h",
                                     prefixes[src], prefixes[dst],
                                     inv_pkg::profile_mask(profile), spec_profile_mask(profile)));
        end
      end
    end
    return count;
  endfunction

  // ===========================================================================
  // Byte helpers
  // ===========================================================================

  function automatic bit [15:0] get16(const ref byte_q_t data, input int offset);
    return {data[offset], data[offset+1]};
  endfunction

  function automatic bit [31:0] get32(const ref byte_q_t data, input int offset);
    return {data[offset], data[offset+1], data[offset+2], data[offset+3]};
  endfunction

  function automatic bit [47:0] get48(const ref byte_q_t data, input int offset);
    return {
      data[offset], data[offset+1], data[offset+2], data[offset+3], data[offset+4], data[offset+5]
    };
  endfunction

  function automatic void put16(ref byte_q_t data, input int offset, input bit [15:0] value);
    data[offset]   = value[15:8];
    data[offset+1] = value[7:0];
  endfunction

  function automatic void put32(ref byte_q_t data, input int offset, input bit [31:0] value);
    for (int idx = 0; idx < 4; idx++) data[offset+idx] = value[31-8*idx-:8];
  endfunction

  function automatic void put48(ref byte_q_t data, input int offset, input bit [47:0] value);
    for (int idx = 0; idx < 6; idx++) data[offset+idx] = value[47-8*idx-:8];
  endfunction

  function automatic string hex_bytes(input byte_q_t data, input int offset, input int count);

    /* verilator no_inline_task */
    string text;
    text = "";
    for (int idx = offset; idx < offset + count && idx < data.size(); idx++) begin
      text = {text, $sformatf("%02x", data[idx])};
    end
    return text;
  endfunction

  // first index where two byte queues differ, -1 if equal
  function automatic int first_difference(input byte_q_t left, input byte_q_t right);
    /* verilator no_inline_task */
    int count;
    count = (left.size() < right.size()) ? left.size() : right.size();
    for (int idx = 0; idx < count; idx++) begin
      if (left[idx] != right[idx]) return idx;
    end
    if (left.size() != right.size()) return count;
    return -1;
  endfunction

  // ===========================================================================
  // Internet checksum
  // ===========================================================================

  function automatic bit [31:0] sum_add(input bit [31:0] sum, input bit [15:0] word);
    bit [31:0] total;
    total = sum + 32'(word);
    return {16'h0, total[15:0]} + {16'h0, total[31:16]};
  endfunction

  function automatic bit [15:0] sum_fold(input bit [31:0] sum);
    bit [31:0] total;
    total = sum;
    while (total[31:16] != 0) total = {16'h0, total[15:0]} + {16'h0, total[31:16]};
    return total[15:0];
  endfunction

  // ones' complement sum of a byte range, odd length padded with zero
  function automatic bit [31:0] sum_bytes(const ref byte_q_t data, input int offset,
                                          input int count, input bit [31:0] sum);
    bit [31:0] acc;
    acc = sum;
    for (int idx = 0; idx < count; idx += 2) begin
      if (idx + 1 < count) acc = sum_add(acc, {data[offset+idx], data[offset+idx+1]});
      else acc = sum_add(acc, {data[offset+idx], 8'h00});
    end
    return acc;
  endfunction

  function automatic bit [15:0] ipv4_header_checksum(const ref byte_q_t data, input int ip_offset,
                                                     input int header_bytes);
    bit [31:0] acc;
    acc = 0;
    for (int idx = 0; idx < header_bytes; idx += 2) begin
      if (idx != 10) acc = sum_add(acc, {data[ip_offset+idx], data[ip_offset+idx+1]});
    end
    return ~sum_fold(acc);
  endfunction

  // TCP or UDP checksum over the pseudo header and the whole segment
  function automatic bit [15:0] l4_checksum(const ref byte_q_t data, input int ip_offset,
                                            input int l4_offset, input int l4_bytes,
                                            input int check_offset);
    bit [31:0] acc;
    acc = 0;
    acc = sum_bytes(data, ip_offset + 12, 8, acc);
    acc = sum_add(acc, {8'h00, data[ip_offset+9]});
    acc = sum_add(acc, 16'(l4_bytes));
    for (int idx = 0; idx < l4_bytes; idx += 2) begin
      bit [15:0] word;
      if (idx + 1 < l4_bytes) word = {data[l4_offset+idx], data[l4_offset+idx+1]};
      else word = {data[l4_offset+idx], 8'h00};
      if (l4_offset + idx != check_offset) acc = sum_add(acc, word);
    end
    return ~sum_fold(acc);
  endfunction

  // incremental update of a checksum field for one changed word
  function automatic bit [15:0] checksum_update(input bit [15:0] check, input bit [15:0] old_word,
                                                input bit [15:0] new_word);
    bit [31:0] acc;
    acc = {16'h0, ~check};
    acc = sum_add(acc, ~old_word);
    acc = sum_add(acc, new_word);
    return ~sum_fold(acc);
  endfunction

  // ===========================================================================
  // Parse graph
  // ===========================================================================

  localparam int unsigned SPEC_GRAPH_STATES = 32;
  localparam int unsigned SPEC_GRAPH_TRANS  = 64;
  localparam int unsigned SPEC_TPIDS        = 4;
  localparam int unsigned SPEC_WINDOW_BYTES = 192;
  localparam int unsigned SPEC_PARSE_STAGES = 10;
  localparam int unsigned SPEC_EDIT_REACH   = 128;
  localparam int unsigned SPEC_L2_READ      = 22;
  localparam logic [15:0] ETYPE_IPV6        = 16'h86DD;
  localparam logic [7:0]  PROTO_ICMPV6      = 8'd58;
  localparam logic [15:0] PORT_VXLAN        = 16'd4789;

  // first stage in which beats 0, 1 and 2 of the window are usable
  localparam int unsigned SPEC_BEAT1_STAGE = 4;
  localparam int unsigned SPEC_BEAT2_STAGE = 6;

  typedef enum bit [2:0] {
    KIND_SKIP      = 3'd0,
    KIND_IPV4      = 3'd1,
    KIND_IPV6      = 3'd2,
    KIND_IPV6_FRAG = 3'd3,
    KIND_PORTS     = 3'd4,
    KIND_ICMP      = 3'd5,
    KIND_TUNNEL    = 3'd6,
    KIND_L2        = 3'd7
  } inv_kind_e;

  typedef struct packed {
    bit [2:0] kind;
    bit [5:0] look_a;
    bit [5:0] look_b;
    bit [3:0] length_at;
    bit [7:0] length_mask;
    bit       length_by_8;
    bit [7:0] length_base;
  } inv_graph_state_t;

  typedef struct packed {
    bit        valid;
    bit [4:0]  state_value;
    bit [4:0]  state_mask;
    bit [31:0] value;
    bit [31:0] mask;
    bit [4:0]  next_state;
    bit        last;
    bit        malformed;
    bit [2:0]  user;
  } inv_graph_trans_t;

  class inv_graph;
    bit               [15:0] tpid       [SPEC_TPIDS];
    bit                      tpid_enable[SPEC_TPIDS];
    inv_graph_state_t        states     [SPEC_GRAPH_STATES];
    inv_graph_trans_t        trans      [SPEC_GRAPH_TRANS];
  endclass

  // Graph entries are built by functions rather than class methods,
  // because Verilator cannot compile a method that writes its own members
  // into a function that is kept out of line.
  function automatic inv_graph_state_t graph_state(input inv_kind_e kind, input int unsigned look_a,
                                                   input int unsigned look_b,
                                                   input int unsigned length_at,
                                                   input bit [7:0] length_mask,
                                                   input bit length_by_8,
                                                   input int unsigned length_base);
    /* verilator no_inline_task */
    return '{kind: kind, look_a: 6'(look_a), look_b: 6'(look_b), length_at: 4'(length_at),
             length_mask: length_mask, length_by_8: length_by_8, length_base: 8'(length_base)};
  endfunction

  function automatic inv_graph_trans_t graph_trans(input int unsigned state_value,
                                                   input bit [4:0] state_mask,
                                                   input bit [31:0] value, input bit [31:0] mask,
                                                   input int unsigned next_state,
                                                   input bit last = 1'b0,
                                                   input bit malformed = 1'b0,
                                                   input bit [2:0] user = 3'd0);
    /* verilator no_inline_task */
    return '{valid: 1'b1, state_value: 5'(state_value), state_mask: state_mask, value: value,
             mask: mask, next_state: 5'(next_state), last: last, malformed: malformed,
             user: user};
  endfunction

  // every TPID disabled, every state skip but state 0, no transition
  function automatic inv_graph empty_graph();
    /* verilator no_inline_task */
    inv_graph graph;
    graph = new();
    foreach (graph.tpid[idx]) begin
      graph.tpid[idx] = '0;
      graph.tpid_enable[idx] = 1'b0;
    end
    foreach (graph.states[idx]) graph.states[idx] = '0;
    foreach (graph.trans[idx]) graph.trans[idx] = '0;
    graph.states[0].kind = KIND_L2;
    return graph;
  endfunction

  function automatic inv_graph graph_copy(input inv_graph graph);
    /* verilator no_inline_task */
    inv_graph other;
    other = empty_graph();
    other.tpid = graph.tpid;
    other.tpid_enable = graph.tpid_enable;
    other.states = graph.states;
    other.trans = graph.trans;
    return other;
  endfunction

  function automatic bit graph_equal(input inv_graph left, input inv_graph right);
    return left != null && right != null && left.tpid == right.tpid &&
        left.tpid_enable == right.tpid_enable && left.states == right.states &&
        left.trans == right.trans;
  endfunction

  // reset graph: Ethernet with two tags, IPv4, TCP, UDP, ICMP
  function automatic inv_graph reset_graph();
    inv_graph graph;
    graph = empty_graph();
    graph.tpid[0] = TPID_CTAG;
    graph.tpid_enable[0] = 1'b1;
    graph.tpid[1] = TPID_STAG;
    graph.tpid_enable[1] = 1'b1;

    // states
    graph.states[1] = graph_state(KIND_IPV4, 6, 8, 0, 8'h0F, 1'b0, 0);
    graph.states[2] = graph_state(KIND_PORTS, 0, 2, 0, 8'h00, 1'b0, 20);
    graph.states[3] = graph_state(KIND_PORTS, 2, 0, 0, 8'h00, 1'b0, 8);
    graph.states[4] = graph_state(KIND_ICMP, 0, 0, 0, 8'h00, 1'b0, 4);

    // transitions
    graph.trans[0] = graph_trans(0, 5'h1F, 32'h0800_0000, 32'hFFFF_0000, 1);
    graph.trans[1] = graph_trans(1, 5'h1F, 32'h0000_0006, 32'h1FFF_00FF, 2);
    graph.trans[2] = graph_trans(1, 5'h1F, 32'h0000_0011, 32'h1FFF_00FF, 3);
    graph.trans[3] = graph_trans(1, 5'h1F, 32'h0000_0001, 32'h1FFF_00FF, 4);
    return graph;
  endfunction

  // reset graph plus IPv6 with its extension headers, ICMPv6 and VXLAN
  function automatic inv_graph ipv6_vxlan_graph();
    inv_graph graph;
    bit [7:0] next_header[8];
    int unsigned next_state[8];
    graph = reset_graph();
    next_header = '{8'd0, 8'd43, 8'd60, 8'd44, 8'd51, 8'd6, 8'd17, 8'd58};
    next_state = '{6, 6, 6, 8, 7, 2, 3, 4};

    // states
    graph.states[5] = graph_state(KIND_IPV6, 6, 0, 0, 8'h00, 1'b0, 40);
    graph.states[6] = graph_state(KIND_SKIP, 0, 0, 1, 8'hFF, 1'b1, 8);
    graph.states[7] = graph_state(KIND_SKIP, 0, 0, 1, 8'hFF, 1'b0, 8);
    graph.states[8] = graph_state(KIND_IPV6_FRAG, 0, 2, 0, 8'h00, 1'b0, 8);
    graph.states[9] = graph_state(KIND_TUNNEL, 0, 0, 0, 8'h00, 1'b0, 8);

    // transitions
    graph.trans[4] = graph_trans(0, 5'h1F, 32'h86DD_0000, 32'hFFFF_0000, 5);
    foreach (next_header[idx]) begin
      graph.trans[5 + idx] = graph_trans(5, 5'h1F, {next_header[idx], 24'h0}, 32'hFF00_0000,
                      next_state[idx]);
      graph.trans[13 + idx] = graph_trans(6, 5'h1E, {next_header[idx], 24'h0}, 32'hFF00_0000,
                      next_state[idx]);
      graph.trans[21 + idx] = graph_trans(8, 5'h1F, {next_header[idx], 24'h0}, 32'hFF00_FFF8,
                      next_state[idx]);
    end
    graph.trans[29] = graph_trans(3, 5'h1F, 32'h12B5_0000, 32'hFFFF_0000, 9);
    graph.trans[30] = graph_trans(9, 5'h1F, 32'h0800_0000, 32'h0800_0000, 0);
    return graph;
  endfunction

  // ---------------------------------------------------------------------------
  // Graph registers
  // ---------------------------------------------------------------------------

  localparam bit [11:0] SPEC_REG_GRAPH_CTRL   = 12'h280;
  localparam bit [11:0] SPEC_REG_GRAPH_STATUS = 12'h284;
  localparam bit [11:0] SPEC_REG_TPID         = 12'h290;
  localparam bit [11:0] SPEC_REG_STATE        = 12'h400;
  localparam bit [11:0] SPEC_REG_TRANS        = 12'h800;

  typedef struct packed {
    bit [11:0] offset;
    bit [31:0] value;
  } inv_reg_write_t;

  typedef inv_reg_write_t inv_reg_writes_t[$];

  // register value of one graph register, as written and as read back
  function automatic bit [31:0] graph_reg_value(input inv_graph graph, input bit [11:0] offset,
                                                output bit mapped);
    /* verilator no_inline_task */
    int unsigned index;
    mapped = 1'b1;
    if (offset >= SPEC_REG_TPID && offset < SPEC_REG_TPID + 4 * SPEC_TPIDS) begin
      index = (offset - SPEC_REG_TPID) / 4;
      return {15'h0, graph.tpid_enable[index], graph.tpid[index]};
    end
    if (offset >= SPEC_REG_STATE && offset < SPEC_REG_STATE + 8 * SPEC_GRAPH_STATES) begin
      inv_graph_state_t entry;
      index = (offset - SPEC_REG_STATE) / 8;
      entry = graph.states[index];
      if (index == 0) entry = '{kind: KIND_L2, default: '0};
      if (offset[2] == 1'b0) begin
        return {3'h0, entry.length_by_8, entry.length_at, 2'h0, entry.look_b[5:1], 1'b0, 2'h0,
                entry.look_a[5:1], 1'b0, 5'h0, entry.kind};
      end
      return {16'h0, entry.length_base[7:1], 1'b0, entry.length_mask};
    end
    if (offset >= SPEC_REG_TRANS && offset < SPEC_REG_TRANS + 16 * SPEC_GRAPH_TRANS) begin
      inv_graph_trans_t entry;
      index = (offset - SPEC_REG_TRANS) / 16;
      entry = graph.trans[index];
      case (offset[3:2])
        2'd0: return entry.value;
        2'd1: return entry.mask;
        2'd2: return {entry.valid, 18'h0, entry.state_mask, 3'h0, entry.state_value};
        default: return {17'h0, entry.user, 2'h0, entry.malformed, entry.last, 3'h0,
                         entry.next_state};
      endcase
    end
    mapped = 1'b0;
    return '0;
  endfunction

  // every writable graph register in offset order; state 0 is read-only
  function automatic inv_reg_writes_t graph_writes(input inv_graph graph);
    /* verilator no_inline_task */
    inv_reg_writes_t writes;
    bit mapped;
    for (int idx = 0; idx < int'(SPEC_TPIDS); idx++) begin
      bit [11:0] offset;
      offset = SPEC_REG_TPID + 12'(4 * idx);
      writes.push_back('{offset: offset, value: graph_reg_value(graph, offset, mapped)});
    end
    for (int idx = 1; idx < int'(SPEC_GRAPH_STATES); idx++) begin
      for (int word = 0; word < 2; word++) begin
        bit [11:0] offset;
        offset = SPEC_REG_STATE + 12'(8 * idx + 4 * word);
        writes.push_back('{offset: offset, value: graph_reg_value(graph, offset, mapped)});
      end
    end
    for (int idx = 0; idx < int'(SPEC_GRAPH_TRANS); idx++) begin
      for (int word = 0; word < 4; word++) begin
        bit [11:0] offset;
        offset = SPEC_REG_TRANS + 12'(16 * idx + 4 * word);
        writes.push_back('{offset: offset, value: graph_reg_value(graph, offset, mapped)});
      end
    end
    return writes;
  endfunction

  // the writes that turn shadow graph from into graph to (driver step 2)
  function automatic inv_reg_writes_t graph_change_writes(input inv_graph from,
                                                          input inv_graph to);
    /* verilator no_inline_task */
    inv_reg_writes_t all;
    inv_reg_writes_t changed;
    bit mapped;
    all = graph_writes(to);
    foreach (all[idx]) begin
      if (graph_reg_value(from, all[idx].offset, mapped) != all[idx].value) begin
        changed.push_back(all[idx]);
      end
    end
    return changed;
  endfunction

  // a graph register write applied to a model copy; 0 for an offset that
  // is not a writable graph register
  function automatic bit graph_apply_write(input inv_graph graph, input bit [11:0] offset,
                                           input bit [31:0] value);
    /* verilator no_inline_task */
    int unsigned index;
    if (offset >= SPEC_REG_TPID && offset < SPEC_REG_TPID + 4 * SPEC_TPIDS) begin
      index = (offset - SPEC_REG_TPID) / 4;
      graph.tpid[index] = value[15:0];
      graph.tpid_enable[index] = value[16];
      return 1'b1;
    end
    if (offset >= SPEC_REG_STATE && offset < SPEC_REG_STATE + 8 * SPEC_GRAPH_STATES) begin
      index = (offset - SPEC_REG_STATE) / 8;
      if (index == 0) return 1'b0;
      if (offset[2] == 1'b0) begin
        graph.states[index].kind        = value[2:0];
        graph.states[index].look_a      = {value[13:9], 1'b0};
        graph.states[index].look_b      = {value[21:17], 1'b0};
        graph.states[index].length_at   = value[27:24];
        graph.states[index].length_by_8 = value[28];
      end else begin
        graph.states[index].length_mask = value[7:0];
        graph.states[index].length_base = {value[15:9], 1'b0};
      end
      return 1'b1;
    end
    if (offset >= SPEC_REG_TRANS && offset < SPEC_REG_TRANS + 16 * SPEC_GRAPH_TRANS) begin
      index = (offset - SPEC_REG_TRANS) / 16;
      case (offset[3:2])
        2'd0: graph.trans[index].value = value;
        2'd1: graph.trans[index].mask = value;
        2'd2: begin
          graph.trans[index].state_value = value[4:0];
          graph.trans[index].state_mask  = value[12:8];
          graph.trans[index].valid       = value[31];
        end
        default: begin
          graph.trans[index].next_state = value[4:0];
          graph.trans[index].last       = value[8];
          graph.trans[index].malformed  = value[9];
          graph.trans[index].user       = value[14:12];
        end
      endcase
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Parser
  // ===========================================================================

  // one header recorded by a parse step
  typedef struct {
    inv_kind_e kind;
    int        offset;
    int        length;
    int        tags;
    bit [15:0] ether_type;
    int        stage;
  } inv_header_t;

  typedef enum int {
    END_DONE,
    END_MALFORMED,
    END_INCOMPLETE
  } inv_parse_end_e;

  typedef struct {
    inv_key_t       key;
    int             tags;             // tags of the outer Ethernet header
    int             l3_offset;        // IP header, else the end of the L2 header
    bit             ipv4;             // the key's IP header is IPv4
    bit             ipv6;             // the key's IP header is IPv6
    int             ip_header_bytes;
    int             ip_total_len;     // IPv4 total length, IPv6 payload length + 40
    bit             first_fragment;
    bit             l4_ports;         // TCP or UDP header that the editor may edit
    bit             icmp;
    int             l4_offset;        // L4 header, else the end of the IP header
    bit [7:0]       ttl;              // IPv4 TTL or IPv6 hop limit
    inv_parse_end_e ending;
    int             end_stage;        // stage of the last step, 11 past the last stage
    int             steps;
    int             records;
    inv_header_t    headers[SPEC_PARSE_STAGES];
  } inv_parse_t;

  // a window byte; bytes at or past the frame's end read 0
  function automatic bit [7:0] window_byte(const ref byte_q_t data, input int offset);
    if (offset < 0 || offset >= data.size() || offset >= int'(SPEC_WINDOW_BYTES)) return 8'h00;
    return data[offset];
  endfunction

  function automatic bit [15:0] window_word(const ref byte_q_t data, input int offset);
    return {window_byte(data, offset), window_byte(data, offset + 1)};
  endfunction

  function automatic int usable_stage(input int deepest);
    if (deepest < 64) return 1;
    if (deepest < 128) return int'(SPEC_BEAT1_STAGE);
    return int'(SPEC_BEAT2_STAGE);
  endfunction

  // first matching valid transition, -1 for none
  function automatic int match_transition(input inv_graph graph, input int unsigned state,
                                          input bit [31:0] lookahead);
    for (int idx = 0; idx < int'(SPEC_GRAPH_TRANS); idx++) begin
      inv_graph_trans_t entry;
      entry = graph.trans[idx];
      if (entry.valid && (((5'(state) ^ entry.state_value) & entry.state_mask) == 0) &&
          (((lookahead ^ entry.value) & entry.mask) == 0)) begin
        return idx;
      end
    end
    return -1;
  endfunction

  // The chain of steps, the header checks and the stage schedule. Fills
  // the recorded headers, the user flags and the ending.
  function automatic void parse_steps(const ref byte_q_t data, input inv_graph graph,
                                      ref inv_parse_t result, output bit [2:0] user);
    int unsigned state;
    int offset;
    int stage;
    int frame_len;
    frame_len = data.size();
    user = 3'h0;
    state = 0;
    offset = 0;
    stage = 0;
    result.ending = END_DONE;
    result.steps = 0;
    result.records = 0;
    forever begin
      inv_graph_state_t entry;
      inv_kind_e kind;
      int deepest;
      int length;
      int tags;
      bit [15:0] ether_type;
      bit [31:0] lookahead;
      int hit;
      bit [7:0] first_byte;

      entry = graph.states[state];
      kind = (state == 0) ? KIND_L2 : inv_kind_e'(entry.kind);
      tags = 0;
      ether_type = '0;

      // bytes read and the stage they allow
      if (kind == KIND_L2) begin
        deepest = offset + int'(SPEC_L2_READ) - 1;
      end else begin
        deepest = offset + int'(entry.look_a) + 1;
        if (offset + int'(entry.look_b) + 1 > deepest) deepest = offset + int'(entry.look_b) + 1;
        if (entry.length_mask != 0 && offset + int'(entry.length_at) > deepest) begin
          deepest = offset + int'(entry.length_at);
        end
      end
      stage = (deepest < int'(SPEC_WINDOW_BYTES) && usable_stage(deepest) > stage + 1) ?
          usable_stage(deepest) : stage + 1;
      result.end_stage = (stage > int'(SPEC_PARSE_STAGES)) ? int'(SPEC_PARSE_STAGES) + 1 : stage;
      if (stage > int'(SPEC_PARSE_STAGES)) begin
        result.ending = END_INCOMPLETE;
        return;
      end
      result.steps++;
      if (deepest >= int'(SPEC_WINDOW_BYTES)) begin
        result.ending = END_INCOMPLETE;
        return;
      end

      // length and lookahead
      if (kind == KIND_L2) begin
        for (int tag = 0; tag < 2; tag++) begin
          bit is_tag;
          is_tag = 1'b0;
          for (int idx = 0; idx < int'(SPEC_TPIDS); idx++) begin
            if (graph.tpid_enable[idx] &&
                window_word(data, offset + 12 + 4 * tag) == graph.tpid[idx]) begin
              is_tag = 1'b1;
            end
          end
          if (!is_tag || tags != tag) break;
          tags++;
        end
        length = 14 + 4 * tags;
        ether_type = window_word(data, offset + 12 + 4 * tags);
        lookahead = {ether_type, 16'h0000};
        if (state == 0 && offset == 0) result.tags = tags;
      end else begin
        length = int'(window_byte(data, offset + int'(entry.length_at)) & entry.length_mask) *
            (entry.length_by_8 ? 8 : 4) + int'(entry.length_base);
        lookahead = {window_word(data, offset + int'(entry.look_a)),
                     window_word(data, offset + int'(entry.look_b))};
      end

      // header checks, in the order of the specification
      if (offset + length > int'(SPEC_WINDOW_BYTES)) begin
        result.ending = END_INCOMPLETE;
        return;
      end
      if (offset + length > frame_len) begin
        result.ending = END_MALFORMED;
        return;
      end
      first_byte = window_byte(data, offset);
      if (kind == KIND_IPV4 && (first_byte[7:4] != 4'd4 || first_byte[3:0] < 4'd5)) begin
        result.ending = END_MALFORMED;
        return;
      end
      if (kind == KIND_IPV6 && first_byte[7:4] != 4'd6) begin
        result.ending = END_MALFORMED;
        return;
      end
      hit = match_transition(graph, state, lookahead);
      if (hit >= 0) user |= graph.trans[hit].user;
      if (hit >= 0 && graph.trans[hit].malformed) begin
        result.ending = END_MALFORMED;
        return;
      end

      // record, then the next state or the end
      result.headers[result.records] = '{kind: kind, offset: offset, length: length, tags: tags,
                                         ether_type: ether_type, stage: stage};
      result.records++;
      if (hit < 0 || graph.trans[hit].last) return;
      state = int'(graph.trans[hit].next_state);
      offset += length;
    end
  endfunction

  // key and editor facts from the recorded headers after the last tunnel
  function automatic inv_parse_t parse_frame_graph(input byte_q_t data, input int unsigned port,
                                                   input inv_graph graph);
    /* verilator no_inline_task */
    inv_parse_t result;
    bit [2:0] user;
    int first;
    int l2;
    int ip;
    int l4;
    int ext;
    int frag;
    int tunnel;

    result.key             = '0;
    result.tags            = 0;
    result.l3_offset       = 0;
    result.ipv4            = 1'b0;
    result.ipv6            = 1'b0;
    result.ip_header_bytes = 0;
    result.ip_total_len    = 0;
    result.first_fragment  = 1'b0;
    result.l4_ports        = 1'b0;
    result.icmp            = 1'b0;
    result.l4_offset       = 0;
    result.ttl             = '0;
    result.end_stage       = 0;
    result.key.in_port     = 16'(port);
    parse_steps(data, graph, result, user);
    result.key.flags.user = user;
    result.key.flags.header_malformed = (result.ending == END_MALFORMED);
    result.key.flags.parse_incomplete = (result.ending == END_INCOMPLETE);

    // headers of the key
    tunnel = -1;
    for (int idx = 0; idx < result.records; idx++) begin
      if (result.headers[idx].kind == KIND_TUNNEL) tunnel = idx;
    end
    first = tunnel + 1;
    l2 = -1;
    ip = -1;
    l4 = -1;
    for (int idx = first; idx < result.records; idx++) begin
      case (result.headers[idx].kind)
        KIND_L2: l2 = idx;
        KIND_IPV4, KIND_IPV6: ip = idx;
        KIND_PORTS, KIND_ICMP: l4 = idx;
        default: ;
      endcase
    end
    ext = -1;
    frag = -1;
    if (ip >= 0) begin
      for (int idx = ip + 1; idx < result.records; idx++) begin
        if (result.headers[idx].kind == KIND_SKIP || result.headers[idx].kind == KIND_IPV6_FRAG) begin
          ext = idx;
        end
        if (result.headers[idx].kind == KIND_IPV6_FRAG) frag = idx;
      end
    end

    // tunnel
    if (tunnel >= 0) begin
      int at;
      at = result.headers[tunnel].offset;
      result.key.flags.tunnel = 1'b1;
      result.key.tun_vni = {window_byte(data, at + 4), window_byte(data, at + 5),
                            window_byte(data, at + 6)};
    end

    // Ethernet
    if (l2 >= 0) begin
      int at;
      at = result.headers[l2].offset;
      result.key.eth_dst  = {window_word(data, at), window_word(data, at + 2),
                             window_word(data, at + 4)};
      result.key.eth_src  = {window_word(data, at + 6), window_word(data, at + 8),
                             window_word(data, at + 10)};
      result.key.eth_type = result.headers[l2].ether_type;
      if (result.headers[l2].tags != 0) begin
        bit [15:0] tci;
        tci = window_word(data, at + 14);
        result.key.flags.vlan_tagged = 1'b1;
        result.key.vlan_pcp = tci[15:13];
        result.key.vlan_id  = tci[11:0];
      end
      result.l3_offset = at + result.headers[l2].length;
    end

    // IP
    if (ip >= 0) begin
      int at;
      at = result.headers[ip].offset;
      result.l3_offset = at;
      result.ip_header_bytes = result.headers[ip].length;
      result.l4_offset = at + result.headers[ip].length;
      if (result.headers[ip].kind == KIND_IPV4) begin
        bit [15:0] fragment;
        bit [7:0] tos;
        fragment = window_word(data, at + 6);
        tos = window_byte(data, at + 1);
        result.ipv4 = 1'b1;
        result.ip_total_len = int'(window_word(data, at + 2));
        result.ttl = window_byte(data, at + 8);
        result.key.ip_tos = tos[7:2];
        result.key.ip_proto = window_byte(data, at + 9);
        result.key.ip_src = {IPV4_MAPPED, window_word(data, at + 12), window_word(data, at + 14)};
        result.key.ip_dst = {IPV4_MAPPED, window_word(data, at + 16), window_word(data, at + 18)};
        result.key.flags.ip_fragment = fragment[13] || (fragment[12:0] != 0);
        result.first_fragment = (fragment[12:0] == 0);
      end else begin
        bit [31:0] head;
        head = {window_word(data, at), window_word(data, at + 2)};
        result.ipv6 = 1'b1;
        result.ip_total_len = int'(window_word(data, at + 4)) + 40;
        result.ttl = window_byte(data, at + 7);
        result.key.ip_tos = head[27:22];
        result.key.ip_label = head[19:0];
        for (int idx = 0; idx < 8; idx++) begin
          result.key.ip_src[127-16*idx-:16] = window_word(data, at + 8 + 2 * idx);
          result.key.ip_dst[127-16*idx-:16] = window_word(data, at + 24 + 2 * idx);
        end
        result.key.ip_proto = (ext >= 0) ? window_byte(data, result.headers[ext].offset) :
            window_byte(data, at + 6);
        result.first_fragment = 1'b1;
        if (frag >= 0) begin
          bit [15:0] fragment;
          fragment = window_word(data, result.headers[frag].offset + 2);
          result.key.flags.ip_fragment = fragment[0] || (fragment[15:3] != 0);
          result.first_fragment = (fragment[15:3] == 0);
        end
      end
    end

    // L4, whose fields stay 0 without an IP header
    if (l4 >= 0 && ip >= 0) begin
      int at;
      at = result.headers[l4].offset;
      result.l4_offset = at;
      if (result.headers[l4].kind == KIND_ICMP) begin
        result.icmp       = 1'b1;
        result.key.l4_src = {8'h00, window_byte(data, at)};
        result.key.l4_dst = {8'h00, window_byte(data, at + 1)};
      end else begin
        result.key.l4_src = window_word(data, at);
        result.key.l4_dst = window_word(data, at + 2);
        result.l4_ports = !result.key.flags.header_malformed &&
            (result.key.ip_proto == PROTO_TCP || result.key.ip_proto == PROTO_UDP);
      end
    end
    return result;
  endfunction

  // frame parsed by the reset graph, which gives the key of release 1.0
  function automatic inv_parse_t parse_frame(input byte_q_t data, input int unsigned port);
    /* verilator no_inline_task */
    return parse_frame_graph(data, port, reset_graph());
  endfunction

  // ===========================================================================
  // Ingress disposition
  // ===========================================================================

  function automatic inv_in_drop_e ingress_drop(input int unsigned length, input bit mac_error);

    /* verilator no_inline_task */
    if (length > FRAME_MAX_BYTES) return DROP_OVERSIZE;
    if (mac_error) return DROP_MAC_ERR;
    if (length < FRAME_MIN_BYTES) return DROP_RUNT;
    return DROP_NONE;
  endfunction

  // ===========================================================================
  // Header editor
  // ===========================================================================

  // the IP header of the key, which the editor may edit
  function automatic bit has_ip_header(const ref inv_parse_t parsed);
    return (parsed.ipv4 || parsed.ipv6) && !parsed.key.flags.header_malformed;
  endfunction

  // offset of the L4 checksum the port and address edits update, -1 for none
  function automatic int l4_check_offset(const ref inv_parse_t parsed, const ref byte_q_t data);
    if (!parsed.l4_ports || !has_ip_header(parsed)) return -1;
    if (parsed.key.ip_proto == PROTO_TCP) return parsed.l4_offset + 16;
    // over IPv4 a received UDP checksum of zero means none and stays zero
    if (parsed.ipv4 && get16(data, parsed.l4_offset + 6) == 16'h0000) return -1;
    return parsed.l4_offset + 6;
  endfunction

  // rewrite one 16-bit word and update the checksums that cover it
  function automatic void edit_word(ref byte_q_t data, input int offset, input bit [15:0] value,
                                    input int ip_check_at, input int l4_check_at);
    bit [15:0] old_word;
    old_word = get16(data, offset);
    if (ip_check_at >= 0) begin
      put16(data, ip_check_at, checksum_update(get16(data, ip_check_at), old_word, value));
    end
    if (l4_check_at >= 0) begin
      put16(data, l4_check_at, checksum_update(get16(data, l4_check_at), old_word, value));
    end
    put16(data, offset, value);
  endfunction

  function automatic bit ttl_expires(input byte_q_t data, input inv_parse_t parsed,
                                     input inv_action_t action);

    /* verilator no_inline_task */
    return action.dec_ttl && has_ip_header(parsed) && parsed.ttl <= 8'd1;
  endfunction

  // an IP or L4 edit on a tunneled frame, which is not delivered
  function automatic bit tunnel_edit(input inv_parse_t parsed, input inv_action_t action);
    /* verilator no_inline_task */
    return parsed.key.flags.tunnel && (action.set_ip_src || action.set_ip_dst || action.set_dscp ||
                                       action.set_l4_src || action.set_l4_dst || action.dec_ttl);
  endfunction

  // deepest byte that the edits of an action write on this frame, the
  // checksums that they update included, -1 when they write none
  function automatic int deepest_edit(input inv_parse_t parsed, input inv_action_t action);
    /* verilator no_inline_task */
    int deepest;
    int ip;
    int l4_check_end;
    deepest = -1;
    ip = parsed.l3_offset;
    l4_check_end = !parsed.l4_ports ? -1 :
        (parsed.key.ip_proto == PROTO_TCP) ? parsed.l4_offset + 17 : parsed.l4_offset + 7;
    if (action.set_eth_dst || action.set_eth_src) deepest = 11;
    if (action.vlan_op == VLAN_PUSH || (action.vlan_op != VLAN_KEEP && parsed.tags != 0)) begin
      deepest = 15;
    end
    if (has_ip_header(parsed) && parsed.ipv4) begin
      if (action.set_dscp || action.dec_ttl) deepest = (ip + 11 > deepest) ? ip + 11 : deepest;
      if (action.set_ip_src || action.set_ip_dst) begin
        int last;
        last = action.set_ip_dst ? ip + 19 : ip + 15;
        if (l4_check_end > last) last = l4_check_end;
        if (last > deepest) deepest = last;
      end
    end
    if (has_ip_header(parsed) && parsed.ipv6) begin
      if (action.dec_ttl && ip + 7 > deepest) deepest = ip + 7;
      if (action.set_dscp && ip + 1 > deepest) deepest = ip + 1;
    end
    if (parsed.l4_ports && (action.set_l4_src || action.set_l4_dst)) begin
      int last;
      last = action.set_l4_dst ? parsed.l4_offset + 3 : parsed.l4_offset + 1;
      if (l4_check_end > last) last = l4_check_end;
      if (last > deepest) deepest = last;
    end
    return deepest;
  endfunction

  function automatic bit past_reach(input inv_parse_t parsed, input inv_action_t action);
    /* verilator no_inline_task */
    return deepest_edit(parsed, action) >= int'(SPEC_EDIT_REACH);
  endfunction

  // field rewrites on the received frame, then the VLAN operation
  function automatic byte_q_t edit_frame(input byte_q_t data, input inv_parse_t parsed,
                                         input inv_action_t action);
    /* verilator no_inline_task */
    byte_q_t out;
    int ip;
    int l4;
    int l4_check;
    bit l4_touched;
    out = data;
    ip  = parsed.l3_offset;
    l4  = parsed.l4_offset;
    l4_touched = 1'b0;
    l4_check = l4_check_offset(parsed, data);

    // IPv4
    if (has_ip_header(parsed) && parsed.ipv4 && !parsed.key.flags.tunnel) begin
      if (action.dec_ttl && out[ip+8] > 8'd1) begin
        edit_word(out, ip + 8, {out[ip+8] - 8'd1, out[ip+9]}, ip + 10, -1);
      end
      if (action.set_dscp) begin
        edit_word(out, ip, {out[ip], action.dscp, out[ip+1][1:0]}, ip + 10, -1);
      end
      if (action.set_ip_src) begin
        edit_word(out, ip + 12, action.ip_src[31:16], ip + 10, l4_check);
        edit_word(out, ip + 14, action.ip_src[15:0], ip + 10, l4_check);
        l4_touched = 1'b1;
      end
      if (action.set_ip_dst) begin
        edit_word(out, ip + 16, action.ip_dst[31:16], ip + 10, l4_check);
        edit_word(out, ip + 18, action.ip_dst[15:0], ip + 10, l4_check);
        l4_touched = 1'b1;
      end
    end

    // IPv6, where neither edit is under a checksum
    if (has_ip_header(parsed) && parsed.ipv6 && !parsed.key.flags.tunnel) begin
      if (action.dec_ttl && out[ip+7] > 8'd1) out[ip+7] = out[ip+7] - 8'd1;
      if (action.set_dscp) begin
        out[ip]   = {out[ip][7:4], action.dscp[5:2]};
        out[ip+1] = {action.dscp[1:0], out[ip+1][5:0]};
      end
    end

    // L4 ports
    if (parsed.l4_ports && !parsed.key.flags.tunnel) begin
      if (action.set_l4_src) begin
        edit_word(out, l4, action.l4_src, -1, l4_check);
        l4_touched = 1'b1;
      end
      if (action.set_l4_dst) begin
        edit_word(out, l4 + 2, action.l4_dst, -1, l4_check);
        l4_touched = 1'b1;
      end
    end
    if (l4_touched && l4_check >= 0 && parsed.key.ip_proto == PROTO_UDP &&
        get16(out, l4_check) == 16'h0) begin
      put16(out, l4_check, 16'hFFFF);
    end

    // Ethernet
    if (action.set_eth_dst) put48(out, 0, action.eth_dst);
    if (action.set_eth_src) put48(out, 6, action.eth_src);

    // VLAN, on the outer Ethernet header
    case (action.vlan_op)
      VLAN_SET: begin
        if (parsed.tags != 0) put16(out, 14, action.vlan_tci);
      end
      VLAN_PUSH: begin
        out.insert(12, TPID_CTAG[15:8]);
        out.insert(13, TPID_CTAG[7:0]);
        out.insert(14, action.vlan_tci[15:8]);
        out.insert(15, action.vlan_tci[7:0]);
      end
      VLAN_POP: begin
        if (parsed.tags != 0) begin
          for (int idx = 0; idx < 4; idx++) out.delete(12);
        end
      end
      default: ;
    endcase
    return out;
  endfunction

  // ===========================================================================
  // Rule tables
  // ===========================================================================

  // one hit of a rule: when its key entered, the cycle by which it had
  // surely left the block, and whether it surely hit this rule
  typedef struct {
    longint      entered;
    longint      left;
    int unsigned bytes;
    bit          certain;
  } inv_hit_t;

  // one STATS_READ of a rule, filled in when its completion is read
  class inv_read;
    bit              clear;
    bit              finished;
    longint          response_cycle;
    longint          done_cycle;
    longint unsigned data0;
    longint unsigned data1;
  endclass

  // counters of one installed rule, shared by its versions across modifies
  class inv_counter;
    longint unsigned packets_low;
    longint unsigned packets_high;
    longint unsigned bytes_low;
    longint unsigned bytes_high;
    int unsigned     cleared_at;  // version of the last STATS_READ with clear

    // read window bookkeeping
    int unsigned     rule_id;
    bit              installed;
    inv_hit_t        hits         [$];
    inv_read         reads        [$];
    int unsigned     next_read;
    longint unsigned taken_packets;
    longint unsigned taken_bytes;
    longint unsigned last_packets;
    longint unsigned last_bytes;
    longint          worst_lag;
    // values written into the counter memory before any hit, until the
    // first read with clear
    longint unsigned base_packets;
    longint unsigned base_bytes;

    function void count(int unsigned bytes, bit certain);
      packets_high++;
      bytes_high += bytes;
      if (certain) begin
        packets_low++;
        bytes_low += bytes;
      end
    endfunction

    // A hit counted after the fact, by a key looked up between versions
    // low_ver and high_ver: one looked up wholly before the last clear was
    // taken by it, and one that straddles the clear may have been.
    function void count_at(int unsigned bytes, bit certain, int unsigned low_ver,
                           int unsigned high_ver);
      if (cleared_at > high_ver) return;
      count(bytes, certain && cleared_at <= low_ver);
    endfunction

    function void clear();
      packets_low  = 0;
      packets_high = 0;
      bytes_low    = 0;
      bytes_high   = 0;
    endfunction

    // counters set to a value that no run reaches; sums wrap at 2^64
    function void preset(longint unsigned packets, longint unsigned bytes);
      base_packets = packets;
      base_bytes   = bytes;
      packets_low  = packets;
      packets_high = packets;
      bytes_low    = bytes;
      bytes_high   = bytes;
    endfunction

    function bit exact();
      return packets_low == packets_high && bytes_low == bytes_high;
    endfunction

    function void log_hit(longint entered, longint left, int unsigned bytes, bit certain);
      hits.push_back('{entered: entered, left: left, bytes: bytes, certain: certain});
    endfunction

    // Each read returns the hits counted before it less those taken by
    // earlier reads with clear. That count must cover every certain hit that
    // left COUNT_LAG cycles before the doorbell response and no hit that
    // entered after the completion was read, and it never falls from one
    // read to the next.
    function int unsigned check_reads(longint known_until, ref string faults[$]);
      int unsigned count;
      count = 0;
      while (next_read < reads.size() && reads[next_read].finished &&
             reads[next_read].done_cycle < known_until) begin
        inv_read read;
        longint unsigned low_packets;
        longint unsigned low_bytes;
        longint unsigned high_packets;
        longint unsigned high_bytes;
        longint unsigned seen_packets;
        longint unsigned seen_bytes;
        read = reads[next_read];
        low_packets = 0;
        low_bytes = 0;
        high_packets = 0;
        high_bytes = 0;
        foreach (hits[idx]) begin
          if (hits[idx].certain && hits[idx].left + COUNT_LAG <= read.response_cycle) begin
            low_packets++;
            low_bytes += hits[idx].bytes;
          end
          if (hits[idx].entered <= read.done_cycle) begin
            high_packets++;
            high_bytes += hits[idx].bytes;
          end
        end
        seen_packets = taken_packets + read.data0 - base_packets;
        seen_bytes = taken_bytes + read.data1 - base_bytes;

        // lag the read needs: how long before the response the earliest
        // certain hit it left out had left
        begin
          longint left_times[$];
          foreach (hits[idx]) begin
            if (hits[idx].certain && hits[idx].left < read.response_cycle) begin
              left_times.push_back(hits[idx].left);
            end
          end
          if (left_times.size() > seen_packets) begin
            left_times.sort();
            if (read.response_cycle - left_times[seen_packets] > worst_lag) begin
              worst_lag = read.response_cycle - left_times[seen_packets];
            end
          end
        end
        if (seen_packets < low_packets || seen_packets > high_packets || seen_bytes < low_bytes ||
            seen_bytes > high_bytes || seen_packets < last_packets || seen_bytes < last_bytes) begin
          faults.push_back($sformatf({
                           "STATS_READ of rule %0d answered at %0d, read at %0d: %0d packets ",
                           "%0d bytes, %0d taken by earlier clears, window %0d..%0d packets ",
                           "%0d..%0d bytes, earlier read saw %0d packets"},
                           rule_id, read.response_cycle, read.done_cycle, read.data0, read.data1,
                           taken_packets, low_packets, high_packets, low_bytes, high_bytes,
                           last_packets));
        end
        last_packets = seen_packets;
        last_bytes = seen_bytes;
        if (read.clear) begin
          taken_packets = seen_packets;
          taken_bytes = seen_bytes;
          base_packets = 0;
          base_bytes = 0;
        end
        next_read++;
        count++;
      end
      return count;
    endfunction
  endclass

  // one version of a rule, live for versions add_ver <= v < del_ver
  class inv_rule;
    int unsigned                 add_ver;
    int unsigned                 del_ver;
    int                          unit;  // bank, or -1 for the ternary unit
    int                          slot;
    logic        [RULE_ID_W-1:0] rule_id;
    logic        [   PRIO_W-1:0] prio;
    inv_action_t                 action;
    logic        [TIMEOUT_W-1:0] timeout;
    inv_key_t                    value;
    inv_key_t                    mask;
    inv_counter                  counter;

    function bit live_at(int unsigned version);
      return add_ver <= version && version < del_ver;
    endfunction

    function bit same_outcome(inv_rule other);
      if (other == null) return 1'b0;
      return rule_id == other.rule_id && prio == other.prio && action == other.action;
    endfunction

    function string describe();
      if (unit < 0) return $sformatf("tcam slot %0d rule %0d prio %0d", slot, rule_id, prio);
      return $sformatf("bank %0d rule %0d prio %0d", unit, rule_id, prio);
    endfunction
  endclass

  // expected completion of a command: the statuses the specification allows
  typedef struct {
    bit [15:0]       allowed;   // one bit per inv_status_e value
    inv_status_e     likely;
    bit              has_data;
  } inv_expect_t;

  class inv_model;
    int unsigned  num_banks;
    int unsigned  bank_entries;
    int unsigned  tcam_entries;
    int unsigned  rule_ids;
    // occupancy of a bank at which a FULL completion becomes acceptable
    int unsigned  full_percent;

    int unsigned  version;

    inv_profile_t profile_hist[int]   [        $];
    int unsigned  profile_ver[int]    [        $];
    inv_rule      exact_tab[int]      [inv_key_t] [$];
    int unsigned  occupancy[int];
    inv_rule      tcam_tab[int]       [        $];
    inv_counter   counters[int];
    // live entries of a bank by their pair of buckets, {bucket_a, bucket_b}
    int unsigned  pair_count[int]     [int];

    // insert applied at a version, so a refused insert can be undone
    inv_rule      pending_insert[int];
    inv_counter   displaced[int];

    // counters of every insert, and reads waiting for their completion
    inv_counter   installed_counters[$];
    inv_read      pending_read[int];

    function new(int unsigned banks, int unsigned entries, int unsigned ternary);
      inv_profile_t empty;
      num_banks    = banks;
      bank_entries = entries;
      tcam_entries = ternary;
      rule_ids     = banks * entries + ternary;
      full_percent = 90;
      version      = 0;
      empty        = '0;
      for (int bank = 0; bank < int'(banks); bank++) begin
        profile_hist[bank].push_back(empty);
        profile_ver[bank].push_back(0);
        occupancy[bank] = 0;
      end
    endfunction

    // ---------------------------------------------------------------------
    // Queries
    // ---------------------------------------------------------------------

    function inv_profile_t profile_at(int bank, int unsigned at_ver);
      inv_profile_t current;
      current = profile_hist[bank][0];
      for (int idx = 0; idx < profile_hist[bank].size(); idx++) begin
        if (profile_ver[bank][idx] <= at_ver) current = profile_hist[bank][idx];
      end
      return current;
    endfunction

    function inv_key_t masked_key(int bank, inv_key_t key, int unsigned at_ver);
      return key & spec_profile_mask(profile_at(bank, at_ver));
    endfunction

    function inv_rule exact_find(int bank, inv_key_t masked, int unsigned at_ver);
      if (!exact_tab.exists(bank)) return null;
      if (!exact_tab[bank].exists(masked)) return null;
      foreach (exact_tab[bank][masked][idx]) begin
        if (exact_tab[bank][masked][idx].live_at(at_ver)) return exact_tab[bank][masked][idx];
      end
      return null;
    endfunction

    function inv_rule tcam_find(int slot, int unsigned at_ver);
      if (!tcam_tab.exists(slot)) return null;
      foreach (tcam_tab[slot][idx]) begin
        if (tcam_tab[slot][idx].live_at(at_ver)) return tcam_tab[slot][idx];
      end
      return null;
    endfunction

    function bit tcam_match(inv_rule entry, inv_key_t key);
      return ((key ^ entry.value) & entry.mask) == '0;
    endfunction

    // winning rule for a key at one version, null on a miss
    function inv_rule lookup(inv_key_t key, int unsigned at_ver);
      inv_rule best;
      inv_rule entry;
      best = null;
      for (int bank = 0; bank < int'(num_banks); bank++) begin
        entry = exact_find(bank, masked_key(bank, key, at_ver), at_ver);
        if (entry != null && (best == null || entry.prio > best.prio)) best = entry;
      end
      foreach (tcam_tab[slot]) begin
        entry = tcam_find(slot, at_ver);
        if (entry != null && tcam_match(entry, key)) begin
          if (best == null || entry.prio > best.prio) best = entry;
        end
      end
      return best;
    endfunction

    // distinct outcomes over a range of versions; null stands for a miss
    function void lookup_range(inv_key_t key, int unsigned low_ver, int unsigned high_ver,
                               ref inv_rule outcomes[$], ref bit miss_possible);
      inv_rule entry;
      bit seen;
      outcomes.delete();
      miss_possible = 1'b0;
      for (int unsigned at_ver = low_ver; at_ver <= high_ver; at_ver++) begin
        entry = lookup(key, at_ver);
        if (entry == null) begin
          miss_possible = 1'b1;
        end else begin
          seen = 1'b0;
          foreach (outcomes[idx]) if (outcomes[idx] == entry) seen = 1'b1;
          if (!seen) outcomes.push_back(entry);
        end
        if (at_ver == VER_LIVE - 1) break;
      end
    endfunction

    function int unsigned live_entries(int bank);
      return occupancy[bank];
    endfunction

    // Entries whose two buckets are both those of a masked key can sit
    // only in those 8 ways or in the stash, so more of them than that
    // make FULL certain.
    function int bucket_pair(int bank, inv_key_t masked);
      bit [31:0] crc;
      crc = spec_crc32c(profile_at(bank, version).seed, spec_key_t'(masked));
      return int'((spec_bucket_a(crc, bank_entries) << 16) | spec_bucket_b(crc, bank_entries));
    endfunction

    function void count_pair(int bank, inv_key_t masked, int step);
      int pair;
      pair = bucket_pair(bank, masked);
      if (!pair_count[bank].exists(pair)) pair_count[bank][pair] = 0;
      pair_count[bank][pair] = pair_count[bank][pair] + step;
    endfunction

    function bit must_be_full(int bank, inv_key_t masked);
      int pair;
      pair = bucket_pair(bank, masked);
      if (!pair_count.exists(bank) || !pair_count[bank].exists(pair)) return 1'b0;
      return pair_count[bank][pair] + 1 > 2 * BUCKET_SLOTS + STASH_SLOTS;
    endfunction

    function inv_counter counter_of(int unsigned rule_id);
      if (!counters.exists(rule_id)) counters[rule_id] = new();
      return counters[rule_id];
    endfunction

    // the counters a new rule gets, kept so that a refused insert restores
    // the old ones
    function inv_counter install_counter(int unsigned rule_id, bit may_refuse);
      inv_counter counter;
      counter = new();
      counter.rule_id = rule_id;
      counter.installed = 1'b1;
      if (may_refuse) displaced[version] = counters.exists(rule_id) ? counters[rule_id] : null;
      counters[rule_id] = counter;
      installed_counters.push_back(counter);
      return counter;
    endfunction

    function void complete_read(int unsigned at_ver, longint response_cycle, longint done_cycle,
                                longint unsigned data0, longint unsigned data1);
      inv_read read;
      if (!pending_read.exists(at_ver)) return;
      read = pending_read[at_ver];
      read.response_cycle = response_cycle;
      read.done_cycle = done_cycle;
      read.data0 = data0;
      read.data1 = data1;
      read.finished = 1'b1;
      pending_read.delete(at_ver);
    endfunction

    // reads of installed rules completed before known_until, once every hit
    // that entered before that cycle has been logged
    function int unsigned check_reads(longint known_until, ref string faults[$]);
      int unsigned count;
      count = 0;
      foreach (installed_counters[idx]) begin
        if (installed_counters[idx].installed) begin
          count += installed_counters[idx].check_reads(known_until, faults);
        end
      end
      return count;
    endfunction

    // longest time a certain hit had been out of the block and was still
    // not in a read's result
    function longint worst_lag();
      longint worst;
      worst = 0;
      foreach (installed_counters[idx]) begin
        if (installed_counters[idx].worst_lag > worst) worst = installed_counters[idx].worst_lag;
      end
      return worst;
    endfunction

    function int unsigned reads_left();
      int unsigned count;
      count = 0;
      foreach (installed_counters[idx]) begin
        if (installed_counters[idx].installed) begin
          count += installed_counters[idx].reads.size() - installed_counters[idx].next_read;
        end
      end
      return count;
    endfunction

    // ---------------------------------------------------------------------
    // Commands, applied in doorbell order
    // ---------------------------------------------------------------------

    function inv_expect_t expect_only(inv_status_e status);
      inv_expect_t result;
      result.allowed  = '0;
      result.has_data = 1'b0;
      result.allowed[status] = 1'b1;
      result.likely = status;
      return result;
    endfunction

    function inv_rule new_rule(inv_cmd_t cmd, int unit, int slot);
      inv_rule entry;
      entry = new();
      entry.add_ver = version;
      entry.del_ver = VER_LIVE;
      entry.unit    = unit;
      entry.slot    = slot;
      entry.rule_id = cmd.rule_id;
      entry.prio    = cmd.prio;
      entry.action  = cmd.action;
      entry.timeout = cmd.timeout;
      return entry;
    endfunction

    // the new version of a modified rule keeps its key and counters
    function inv_rule modified_rule(inv_rule old, inv_cmd_t cmd);
      inv_rule entry;
      entry = new();
      entry.add_ver = version;
      entry.del_ver = VER_LIVE;
      entry.unit    = old.unit;
      entry.slot    = old.slot;
      entry.rule_id = old.rule_id;
      entry.prio    = cmd.prio;
      entry.action  = cmd.action;
      entry.timeout = cmd.timeout;
      entry.value   = old.value;
      entry.mask    = old.mask;
      entry.counter = old.counter;
      old.del_ver   = version;
      return entry;
    endfunction

    function inv_expect_t apply(inv_cmd_t cmd);
      inv_expect_t result;
      inv_rule entry;
      inv_key_t masked;
      int bank;
      version++;
      bank = int'(cmd.bank);
      if ((cmd.opcode == CMD_EXACT_INSERT || cmd.opcode == CMD_EXACT_MODIFY ||
           cmd.opcode == CMD_TCAM_WRITE || cmd.opcode == CMD_TCAM_MODIFY) &&
          cmd.action.kind == 2'd3) begin
        return expect_only(ST_BAD_ARG);
      end
      case (cmd.opcode)
        CMD_EXACT_INSERT, CMD_EXACT_DELETE, CMD_EXACT_MODIFY: begin
          if (cmd.bank >= num_banks) return expect_only(ST_BAD_ARG);
          if (cmd.opcode == CMD_EXACT_INSERT && cmd.rule_id >= rule_ids) begin
            return expect_only(ST_BAD_ARG);
          end
          masked = masked_key(bank, cmd.key, version);
          entry  = exact_find(bank, masked, version);
          if (cmd.opcode == CMD_EXACT_INSERT) begin
            if (entry != null) return expect_only(ST_EXISTS);
            if (must_be_full(bank, masked)) return expect_only(ST_FULL);
            result = expect_only(ST_OK);
            if (occupancy[bank] * 100 >= full_percent * bank_entries) begin
              result.allowed[ST_FULL] = 1'b1;
            end
            entry = new_rule(cmd, bank, 0);
            entry.value = masked;
            entry.mask = spec_profile_mask(profile_at(bank, version));
            entry.counter = install_counter(cmd.rule_id, 1'b1);
            exact_tab[bank][masked].push_back(entry);
            occupancy[bank]++;
            count_pair(bank, masked, 1);
            pending_insert[version] = entry;
            return result;
          end
          if (entry == null) return expect_only(ST_NOT_FOUND);
          if (cmd.opcode == CMD_EXACT_DELETE) begin
            entry.del_ver = version;
            occupancy[bank]--;
            count_pair(bank, masked, -1);
          end else begin
            exact_tab[bank][masked].push_back(modified_rule(entry, cmd));
          end
          return expect_only(ST_OK);
        end

        CMD_TCAM_WRITE: begin
          if (cmd.slot >= tcam_entries || cmd.rule_id >= rule_ids ||
              (cmd.retire_en && (cmd.retire_slot >= tcam_entries ||
                                 cmd.retire_slot == cmd.slot))) begin
            return expect_only(ST_BAD_ARG);
          end
          if (tcam_find(int'(cmd.slot), version) != null) return expect_only(ST_BUSY);
          entry = new_rule(cmd, -1, int'(cmd.slot));
          entry.value   = cmd.key;
          entry.mask    = inv_key_t'(cmd.mask);
          entry.counter = install_counter(cmd.rule_id, 1'b0);
          tcam_tab[int'(cmd.slot)].push_back(entry);
          if (cmd.retire_en) begin
            inv_rule retired;
            retired = tcam_find(int'(cmd.retire_slot), version - 1);
            if (retired != null && retired != entry) retired.del_ver = version;
          end
          return expect_only(ST_OK);
        end

        CMD_TCAM_MODIFY, CMD_TCAM_DELETE: begin
          if (cmd.slot >= tcam_entries) return expect_only(ST_BAD_ARG);
          entry = tcam_find(int'(cmd.slot), version);
          if (entry == null) return expect_only(ST_NOT_FOUND);
          if (cmd.opcode == CMD_TCAM_DELETE) entry.del_ver = version;
          else tcam_tab[int'(cmd.slot)].push_back(modified_rule(entry, cmd));
          return expect_only(ST_OK);
        end

        CMD_PROFILE_SET: begin
          if (cmd.bank >= num_banks || cmd.profile.src_prefix > SPEC_MAX_PREFIX ||
              cmd.profile.dst_prefix > SPEC_MAX_PREFIX) begin
            return expect_only(ST_BAD_ARG);
          end
          if (occupancy[bank] != 0) return expect_only(ST_BUSY);
          profile_hist[bank].push_back(cmd.profile);
          profile_ver[bank].push_back(version);
          return expect_only(ST_OK);
        end

        CMD_STATS_READ: begin
          inv_counter counter;
          if (cmd.rule_id >= rule_ids) return expect_only(ST_BAD_ARG);
          result = expect_only(ST_OK);
          result.has_data = 1'b1;
          counter = counter_of(cmd.rule_id);
          pending_read[version] = new();
          pending_read[version].clear = cmd.clear;
          counter.reads.push_back(pending_read[version]);
          if (cmd.clear) begin
            counter.clear();
            counter.cleared_at = version;
          end
          return result;
        end

        default: return expect_only(ST_BAD_ARG);
      endcase
    endfunction

    // an insert the design refused with FULL leaves the tables unchanged
    function void refuse_insert(int unsigned at_ver);
      inv_rule entry;
      if (!pending_insert.exists(at_ver)) return;
      entry = pending_insert[at_ver];
      entry.del_ver = entry.add_ver;
      occupancy[entry.unit]--;
      count_pair(entry.unit, entry.value, -1);
      pending_insert.delete(at_ver);
      entry.counter.installed = 1'b0;
      if (counters[entry.rule_id] == entry.counter) begin
        if (displaced[at_ver] != null) counters[entry.rule_id] = displaced[at_ver];
        else counters.delete(entry.rule_id);
      end
      displaced.delete(at_ver);
    endfunction

    function void settle_insert(int unsigned at_ver);
      if (pending_insert.exists(at_ver)) pending_insert.delete(at_ver);
      if (displaced.exists(at_ver)) displaced.delete(at_ver);
    endfunction

    // drop versions that no frame can still look up
    function void prune(int unsigned oldest_ver);
      foreach (exact_tab[bank]) begin
        foreach (exact_tab[bank][masked]) begin
          for (int idx = exact_tab[bank][masked].size() - 1; idx >= 0; idx--) begin
            if (exact_tab[bank][masked][idx].del_ver <= oldest_ver) begin
              exact_tab[bank][masked].delete(idx);
            end
          end
        end
      end
      foreach (tcam_tab[slot]) begin
        for (int idx = tcam_tab[slot].size() - 1; idx >= 0; idx--) begin
          if (tcam_tab[slot][idx].del_ver <= oldest_ver) tcam_tab[slot].delete(idx);
        end
      end
    endfunction
  endclass

  // register values by offset
  typedef logic [31:0] inv_reg_map_t[logic [11:0]];

  // one AXI4-Lite access handed to the bus-functional model
  class inv_bus_req;
    bit            write;
    logic   [11:0] addr;
    logic   [31:0] data;
    logic   [ 3:0] strb;
    logic   [ 2:0] prot;
    logic   [ 1:0] resp;
    longint        start;  // first cycle in which valid may be offered
    longint        offered;  // cycle in which valid was first high
    longint        accepted;
    longint        done;
    bit            finished;

    function new(bit is_write, logic [11:0] address, logic [31:0] value);
      write    = is_write;
      addr     = address;
      data     = value;
      strb     = 4'hF;
      prot     = 3'b000;
      resp     = 2'b00;
      start    = -1;
      offered  = -1;
      accepted = -1;
      done     = -1;
      finished = 1'b0;
    endfunction
  endclass

  // command as issued by the host and its completion
  class inv_cmd_rec;
    inv_cmd_t              cmd;
    inv_expect_t           expected;
    int unsigned           version;  // model version the command creates
    longint                doorbell_cycle;
    longint                accept_cycle;
    longint                response_cycle;  // doorbell write response
    longint                done_cycle;  // completion read from CPL_HEAD
    bit                    done;
    inv_status_e           status;
    longint unsigned       data0;
    longint unsigned       data1;
    bit                    rung;  // doorbell answered
    logic            [1:0] doorbell_resp;
    bit                    expect_ok;  // a refused doorbell is an error
    bit                    finished;  // completed, refused or timed out
    bit                    timed_out;
    longint                limit;  // cycles allowed from doorbell to completion
    longint                ring_at;  // first cycle of the doorbell write, -1 for at once

    function new(inv_cmd_t command);
      cmd            = command;
      version        = 0;
      ring_at        = -1;
      doorbell_cycle = -1;
      accept_cycle   = -1;
      response_cycle = -1;
      done_cycle     = -1;
      done           = 1'b0;
      status         = ST_OK;
      data0          = 0;
      data1          = 0;
      rung           = 1'b0;
      doorbell_resp  = 2'b00;
      expect_ok      = 1'b1;
      finished       = 1'b0;
      timed_out      = 1'b0;
      limit          = 200000;
    endfunction

    function longint latency();
      return done_cycle - doorbell_cycle;
    endfunction
  endclass

  // ===========================================================================
  // Frames and outcomes
  // ===========================================================================

  typedef enum int {
    FATE_FORWARD,
    FATE_MISS_QUEUE,
    FATE_DROP_ACTION,
    FATE_DROP_TTL,
    FATE_DROP_MISS,
    FATE_TO_HOST,
    FATE_EDIT_HOST
  } inv_fate_e;

  // what one classification result does to a frame
  class inv_outcome;
    inv_rule                       rule;  // null on a miss
    inv_fate_e                     fate;
    byte_q_t                       data;  // forwarded frame
    logic            [QUEUE_W-1:0] queue;
    logic            [TUSER_W-1:0] tuser;
    bit                            record;  // an exception record is raised
    inv_exc_reason_e               reason;

    function bit forwards();
      return fate == FATE_FORWARD || fate == FATE_MISS_QUEUE || fate == FATE_TO_HOST;
    endfunction

    function string describe();
      string text;
      text = (rule == null) ? "miss" : rule.describe();
      return $sformatf("%s fate %s queue %0d len %0d", text, fate.name(), queue, data.size());
    endfunction
  endclass

  // per-port disposition settings from the register file
  typedef struct {
    bit                 miss_to_queue;
    logic [QUEUE_W-1:0] miss_queue;
  } inv_port_cfg_t;

  function automatic inv_outcome frame_outcome(input byte_q_t data, input inv_parse_t parsed,
                                               input inv_rule rule, input inv_port_cfg_t cfg);

    /* verilator no_inline_task */
    inv_outcome result;
    result = new();
    result.rule = rule;
    if (rule == null) begin
      result.tuser  = '0;
      result.record = 1'b1;
      result.reason = EXC_MISS;
      if (cfg.miss_to_queue) begin
        result.fate  = FATE_MISS_QUEUE;
        result.data  = data;
        result.queue = cfg.miss_queue;
      end else begin
        result.fate = FATE_DROP_MISS;
      end
      return result;
    end
    result.tuser = {1'b1, rule.rule_id};
    if (rule.action.kind == ACT_DROP) begin
      result.fate = FATE_DROP_ACTION;
    end else if (tunnel_edit(parsed, rule.action)) begin
      result.fate   = FATE_EDIT_HOST;
      result.record = 1'b1;
      result.reason = EXC_TUNNEL_EDIT;
    end else if (ttl_expires(data, parsed, rule.action)) begin
      result.fate   = FATE_DROP_TTL;
      result.record = 1'b1;
      result.reason = EXC_TTL;
    end else if (past_reach(parsed, rule.action)) begin
      result.fate   = FATE_EDIT_HOST;
      result.record = 1'b1;
      result.reason = EXC_REACH;
    end else begin
      result.fate  = (rule.action.kind == ACT_TO_HOST) ? FATE_TO_HOST : FATE_FORWARD;
      result.data  = edit_frame(data, parsed, rule.action);
      result.queue = rule.action.queue;
      if (rule.action.kind == ACT_TO_HOST) begin
        result.record = 1'b1;
        result.reason = EXC_TO_HOST;
      end
    end
    return result;
  endfunction

  function automatic inv_exc_hdr_t exc_header(input inv_outcome outcome, input int unsigned port,
                                              input int unsigned length, input inv_key_t key);

    /* verilator no_inline_task */
    inv_exc_hdr_t header;
    header              = '0;
    header.meta.reason  = outcome.reason;
    header.meta.port    = SRC_W'(port);
    header.meta.hit     = (outcome.rule != null);
    header.meta.rule_id = (outcome.rule != null) ? outcome.rule.rule_id : '0;
    header.meta.length  = LEN_W'(length);
    header.key          = key;
    return header;
  endfunction

  // exception record: key beat, metadata beat, then the first bytes of the
  // frame
  function automatic byte_q_t exc_record_bytes(input byte_q_t data, input inv_exc_hdr_t header);
    /* verilator no_inline_task */
    byte_q_t record;
    logic [BEAT_W-1:0] beat;
    int count;
    beat = header.key;
    for (int idx = 0; idx < KEEP_W; idx++) record.push_back(beat[8*idx+:8]);
    beat = '0;
    beat[$bits(inv_exc_meta_t)-1:0] = header.meta;
    for (int idx = 0; idx < KEEP_W; idx++) record.push_back(beat[8*idx+:8]);
    count = (data.size() < EXC_BYTES) ? data.size() : EXC_BYTES;
    for (int idx = 0; idx < count; idx++) record.push_back(data[idx]);
    return record;
  endfunction

  // frame seen at a port: stimulus and, once known, its timing
  class inv_frame;
    int unsigned id;
    int unsigned port;
    byte_q_t     data;
    bit          mac_error;
    bit          burst;  // start without line-rate spacing
    int unsigned gap;  // extra idle cycles before the first beat
    longint      not_before;  // cycle before which the first beat may not come
    longint      beat_at[$];  // when set, cycle of each later beat after the first
    longint      first_cycle;
    longint      last_cycle;
    bit          sent;
    bit          resync;  // may fall in the post-reset resynchronization
    bit          may_not_ready;  // may arrive before the sweep ends

    function new(int unsigned frame_id, int unsigned frame_port, byte_q_t bytes);
      id            = frame_id;
      port          = frame_port;
      data          = bytes;
      mac_error     = 1'b0;
      burst         = 1'b0;
      gap           = 0;
      not_before    = -1;
      first_cycle   = -1;
      last_cycle    = -1;
      sent          = 1'b0;
      resync        = 1'b0;
      may_not_ready = 1'b0;
    endfunction

    function int unsigned beats();
      return (data.size() + KEEP_W - 1) / KEEP_W;
    endfunction
  endclass

  // key of the lookup variant and, once seen, its result
  class inv_key_item;
    inv_key_t                    key;
    logic        [   META_W-1:0] meta;
    logic        [    LEN_W-1:0] length;
    longint                      not_before;  // first cycle in which it may be offered
    longint                      offer_cycle;
    longint                      accept_cycle;
    longint                      result_cycle;
    logic                        hit;
    logic        [RULE_ID_W-1:0] rule_id;
    logic        [   PRIO_W-1:0] prio;
    inv_action_t                 action;

    function new();
      key          = '0;
      meta         = '0;
      length       = '0;
      not_before   = -1;
      offer_cycle  = -1;
      accept_cycle = -1;
      result_cycle = -1;
      hit          = 1'b0;
      rule_id      = '0;
      prio         = '0;
      action       = '0;
    endfunction
  endclass

  // exception record a frame may raise, one option per possible outcome
  class inv_rec_expect;
    inv_frame   frame;
    inv_key_t   key;
    inv_outcome options  [$];
    bit         required;
  endclass

  // frame leaving a stream
  class inv_out_frame;
    byte_q_t               data;
    int unsigned           beats;
    logic    [QUEUE_W-1:0] tdest;
    logic    [TUSER_W-1:0] tuser;
    longint                first_cycle;
    longint                last_cycle;
  endclass

  // ===========================================================================
  // Frame builder
  // ===========================================================================

  typedef struct {
    bit [47:0] eth_dst;
    bit [47:0] eth_src;
    int        tags;            // 0, 1 or 2
    bit [15:0] outer_tpid;
    bit [15:0] outer_tci;
    bit [15:0] inner_tci;
    bit [15:0] ether_type;      // after the tags
    bit        ipv4;
    int        ip_options;      // bytes, multiple of 4, at most 40
    bit [7:0]  tos;
    bit [7:0]  ttl;
    bit [7:0]  proto;
    bit [31:0] ip_src;
    bit [31:0] ip_dst;
    bit        more_fragments;
    bit [12:0] frag_offset;
    bit [15:0] ip_id;
    bit [15:0] l4_src;
    bit [15:0] l4_dst;
    bit        udp_zero_check;
    int        length;          // whole frame, payload padded to reach it
    bit [31:0] payload_seed;
  } inv_frame_spec_t;

  function automatic inv_frame_spec_t default_spec();

    /* verilator no_inline_task */
    inv_frame_spec_t spec;
    spec              = '{default: 0};
    spec.eth_dst      = 48'h02_00_00_00_00_01;
    spec.eth_src      = 48'h02_00_00_00_00_02;
    spec.outer_tpid   = TPID_CTAG;
    spec.ether_type   = ETYPE_IPV4;
    spec.ipv4         = 1'b1;
    spec.ttl          = 8'd64;
    spec.proto        = PROTO_TCP;
    spec.ip_src       = 32'h0A00_0001;
    spec.ip_dst       = 32'h0A00_0002;
    spec.l4_src       = 16'd1024;
    spec.l4_dst       = 16'd80;
    spec.length       = 64;
    spec.payload_seed = 32'h5EED_0001;
    return spec;
  endfunction

  // xorshift32 step for code that cannot hold an object
  function automatic bit [31:0] next_random(ref bit [31:0] state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  // frame with consistent lengths and checksums; the IP datagram fills the
  // frame, so no Ethernet padding follows it
  function automatic byte_q_t build_frame(input inv_frame_spec_t spec);
    /* verilator no_inline_task */
    byte_q_t data;
    bit [31:0] state;
    int ip;
    int l4;
    int header_bytes;
    int l4_header;
    int total;
    state = (spec.payload_seed == 0) ? 32'h1234_5678 : spec.payload_seed;

    for (int idx = 0; idx < 12; idx++) data.push_back(8'h00);
    put48(data, 0, spec.eth_dst);
    put48(data, 6, spec.eth_src);
    if (spec.tags >= 1) begin
      data.push_back(spec.outer_tpid[15:8]);
      data.push_back(spec.outer_tpid[7:0]);
      data.push_back(spec.outer_tci[15:8]);
      data.push_back(spec.outer_tci[7:0]);
    end
    if (spec.tags >= 2) begin
      data.push_back(TPID_CTAG[15:8]);
      data.push_back(TPID_CTAG[7:0]);
      data.push_back(spec.inner_tci[15:8]);
      data.push_back(spec.inner_tci[7:0]);
    end
    data.push_back(spec.ether_type[15:8]);
    data.push_back(spec.ether_type[7:0]);
    ip = data.size();

    if (!spec.ipv4) begin
      while (data.size() < spec.length) data.push_back(8'(next_random(state)));
      return data;
    end

    header_bytes = 20 + spec.ip_options;
    l4_header = (spec.frag_offset != 0) ? 0 :
                (spec.proto == PROTO_TCP) ? 20 :
                (spec.proto == PROTO_UDP) ? 8 :
                (spec.proto == PROTO_ICMP) ? 8 : 0;
    total = spec.length - ip;
    if (total < header_bytes + l4_header) total = header_bytes + l4_header;
    for (int idx = 0; idx < total; idx++) data.push_back(8'(next_random(state)));

    data[ip]   = {4'd4, 4'(header_bytes / 4)};
    data[ip+1] = spec.tos;
    put16(data, ip + 2, 16'(total));
    put16(data, ip + 4, spec.ip_id);
    data[ip+6] = {2'b00, spec.more_fragments, spec.frag_offset[12:8]};
    data[ip+7] = spec.frag_offset[7:0];
    data[ip+8] = spec.ttl;
    data[ip+9] = spec.proto;
    put16(data, ip + 10, 16'h0);
    put32(data, ip + 12, spec.ip_src);
    put32(data, ip + 16, spec.ip_dst);
    // options: NOP padding ended by End of Options
    for (int idx = 0; idx < spec.ip_options; idx++) begin
      data[ip+20+idx] = (idx == spec.ip_options - 1) ? 8'h00 : 8'h01;
    end
    put16(data, ip + 10, ipv4_header_checksum(data, ip, header_bytes));

    l4 = ip + header_bytes;
    if (l4_header == 0) return data;
    if (spec.proto == PROTO_TCP) begin
      put16(data, l4, spec.l4_src);
      put16(data, l4 + 2, spec.l4_dst);
      data[l4+12] = 8'h50;
      data[l4+13] = 8'h18;
      put16(data, l4 + 16, 16'h0);
      put16(data, l4 + 18, 16'h0);
      if (!spec.more_fragments) begin
        put16(data, l4 + 16, l4_checksum(data, ip, l4, total - header_bytes, l4 + 16));
      end
    end else if (spec.proto == PROTO_UDP) begin
      put16(data, l4, spec.l4_src);
      put16(data, l4 + 2, spec.l4_dst);
      put16(data, l4 + 4, 16'(total - header_bytes));
      put16(data, l4 + 6, 16'h0);
      if (!spec.udp_zero_check && !spec.more_fragments) begin
        bit [15:0] check;
        check = l4_checksum(data, ip, l4, total - header_bytes, l4 + 6);
        put16(data, l4 + 6, (check == 16'h0) ? 16'hFFFF : check);
      end else if (!spec.udp_zero_check) begin
        put16(data, l4 + 6, 16'h1234);
      end
    end else begin
      data[l4]   = spec.l4_src[7:0];
      data[l4+1] = spec.l4_dst[7:0];
      put16(data, l4 + 2, 16'h0);
      put16(data, l4 + 2, ~sum_fold(sum_bytes(data, l4, total - header_bytes, 0)));
    end
    return data;
  endfunction

  // checksums of an output frame recomputed from scratch, as a capture tool
  // would check them; 1 when every checksum present is right
  function automatic bit checksums_ok(input byte_q_t data, output string why);
    /* verilator no_inline_task */
    inv_parse_t parsed;
    int ip;
    int segment;
    why = "";
    parsed = parse_frame(data, 0);
    if (!parsed.ipv4) return 1'b1;
    ip = parsed.l3_offset;
    if (ipv4_header_checksum(data, ip, parsed.ip_header_bytes) != get16(data, ip + 10)) begin
      why = "ipv4 header checksum";
      return 1'b0;
    end
    if (parsed.key.flags.ip_fragment) return 1'b1;
    segment = parsed.ip_total_len - parsed.ip_header_bytes;
    if (parsed.key.ip_proto == PROTO_TCP && segment >= 20) begin
      if (l4_checksum(
              data, ip, parsed.l4_offset, segment, parsed.l4_offset + 16
          ) != get16(
              data, parsed.l4_offset + 16
          )) begin
        why = "tcp checksum";
        return 1'b0;
      end
    end
    if (parsed.key.ip_proto == PROTO_UDP && segment >= 8 && get16(
            data, parsed.l4_offset + 6
        ) != 16'h0) begin
      bit [15:0] check;
      check = l4_checksum(data, ip, parsed.l4_offset, segment, parsed.l4_offset + 6);
      if (check == 16'h0) check = 16'hFFFF;
      if (check != get16(data, parsed.l4_offset + 6)) begin
        why = "udp checksum";
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // TCP or UDP checksum over the IPv6 pseudo header and the segment
  function automatic bit [15:0] l4_checksum_v6(const ref byte_q_t data, input int ip_offset,
                                               input int l4_offset, input int l4_bytes,
                                               input int check_offset, input bit [7:0] proto);
    bit [31:0] acc;
    acc = 0;
    acc = sum_bytes(data, ip_offset + 8, 32, acc);
    acc = sum_add(acc, 16'(l4_bytes >> 16));
    acc = sum_add(acc, 16'(l4_bytes));
    acc = sum_add(acc, {8'h00, proto});
    for (int idx = 0; idx < l4_bytes; idx += 2) begin
      bit [15:0] word;
      if (idx + 1 < l4_bytes) word = {data[l4_offset+idx], data[l4_offset+idx+1]};
      else word = {data[l4_offset+idx], 8'h00};
      if (l4_offset + idx != check_offset) acc = sum_add(acc, word);
    end
    return ~sum_fold(acc);
  endfunction

  // Checksums of a frame parsed by a graph, recomputed from scratch: every
  // recorded IPv4 header, and the TCP or UDP header that follows each IP
  // header and its extension headers, outer and inner headers alike.
  function automatic bit checksums_ok_graph(input byte_q_t data, input inv_graph graph,
                                            output string why);
    /* verilator no_inline_task */
    inv_parse_t parsed;
    why = "";
    parsed = parse_frame_graph(data, 0, graph);
    for (int idx = 0; idx < parsed.records; idx++) begin
      inv_header_t ip;
      bit [7:0] proto;
      bit fragment;
      int ip_end;
      int next;
      ip = parsed.headers[idx];
      if (ip.kind != KIND_IPV4 && ip.kind != KIND_IPV6) continue;
      if (ip.kind == KIND_IPV4) begin
        bit [15:0] flags;
        if (ipv4_header_checksum(data, ip.offset, ip.length) != get16(data, ip.offset + 10)) begin
          why = $sformatf("ipv4 header checksum at byte %0d", ip.offset);
          return 1'b0;
        end
        proto = data[ip.offset+9];
        flags = get16(data, ip.offset + 6);
        fragment = flags[13] || (flags[12:0] != 0);
        ip_end = ip.offset + int'(get16(data, ip.offset + 2));
      end else begin
        proto = data[ip.offset+6];
        fragment = 1'b0;
        ip_end = ip.offset + 40 + int'(get16(data, ip.offset + 4));
      end

      // extension headers up to the L4 header
      next = idx + 1;
      while (next < parsed.records && (parsed.headers[next].kind == KIND_SKIP ||
                                       parsed.headers[next].kind == KIND_IPV6_FRAG)) begin
        if (parsed.headers[next].kind == KIND_IPV6_FRAG) begin
          bit [15:0] offset_word;
          offset_word = get16(data, parsed.headers[next].offset + 2);
          fragment = fragment || offset_word[0] || (offset_word[15:3] != 0);
        end
        proto = data[parsed.headers[next].offset];
        next++;
      end
      if (next >= parsed.records || parsed.headers[next].kind != KIND_PORTS || fragment ||
          ip_end > data.size()) begin
        continue;
      end
      begin
        int at;
        int segment;
        int check_at;
        bit [15:0] want;
        at = parsed.headers[next].offset;
        segment = ip_end - at;
        if (proto == PROTO_TCP && segment >= 20) check_at = at + 16;
        else if (proto == PROTO_UDP && segment >= 8) check_at = at + 6;
        else continue;
        if (proto == PROTO_UDP && ip.kind == KIND_IPV4 && get16(data, check_at) == 16'h0) continue;
        want = (ip.kind == KIND_IPV4) ? l4_checksum(data, ip.offset, at, segment, check_at) :
            l4_checksum_v6(data, ip.offset, at, segment, check_at, proto);
        if (proto == PROTO_UDP && want == 16'h0) want = 16'hFFFF;
        if (want != get16(data, check_at)) begin
          why = $sformatf("%s checksum at byte %0d", (proto == PROTO_TCP) ? "tcp" : "udp", check_at);
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // metadata beat of an exception record, from the field table of the
  // specification rather than the shared package
  function automatic bit [44:0] exc_meta_word(input inv_exc_reason_e reason, input bit port,
                                              input bit [7:0] seq, input bit hit,
                                              input bit [17:0] rule_id, input bit [13:0] length);
    return {3'(reason), port, seq, hit, rule_id, length};
  endfunction

  // ===========================================================================
  // Port counters
  // ===========================================================================

  // name of counter word n of a port block, in register order
  function automatic string counter_name(input int unsigned index);
    /* verilator no_inline_task */
    case (index)
      0:       return "FRAMES_IN";
      1:       return "BYTES_IN";
      2:       return "HITS";
      3:       return "MISSES";
      4:       return "DROP_RUNT";
      5:       return "DROP_MAC_ERR";
      6:       return "DROP_OVERSIZE";
      7:       return "DROP_NOT_READY";
      8:       return "DROP_LATE";
      9:       return "DROP_OUT_FULL";
      10:      return "DROP_ACTION";
      11:      return "DROP_TTL";
      12:      return "DROP_MISS";
      13:      return "EXC_SENT";
      14:      return "EXC_REFUSED";
      15:      return "EDIT_HOST";
      default: return $sformatf("counter %0d", index);
    endcase
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic inv_cmd_t blank_command(input inv_opcode_e opcode);
    /* verilator no_inline_task */
    inv_cmd_t cmd;
    cmd = '0;
    cmd.opcode = opcode;
    return cmd;
  endfunction

  function automatic inv_action_t forward_action(input int unsigned queue);
    /* verilator no_inline_task */
    inv_action_t action;
    action = '0;
    action.kind = ACT_FORWARD;
    action.queue = QUEUE_W'(queue);
    return action;
  endfunction

  function automatic inv_key_t field_mask(input logic [NUM_FIELDS-1:0] field_en,
                                          input int unsigned src_prefix,
                                          input int unsigned dst_prefix);
    /* verilator no_inline_task */
    inv_profile_t profile;
    profile = '0;
    profile.field_en = field_en;
    profile.src_prefix = 8'(src_prefix);
    profile.dst_prefix = 8'(dst_prefix);
    return spec_profile_mask(profile);
  endfunction

  function automatic inv_key_t full_mask();
    /* verilator no_inline_task */
    return '1;
  endfunction

  // The profile of each bank in the top-level tests. The prefixes are the
  // IPv4 prefixes of release 1.0 on IPv4-mapped addresses (96 + n). The
  // tunnel and flow label fields are zero in every parsed frame, so they
  // change only the keys of the lookup variant.
  function automatic inv_profile_t standard_profile(input int unsigned bank);
    /* verilator no_inline_task */
    inv_profile_t profile;
    profile = '0;
    profile.seed = 32'h9E37_79B9 * (bank + 1);
    if (bank == 0) begin
      profile.field_en[FLD_ETH_TYPE] = 1'b1;
      profile.field_en[FLD_IP_SRC] = 1'b1;
      profile.field_en[FLD_IP_DST] = 1'b1;
      profile.field_en[FLD_IP_PROTO] = 1'b1;
      profile.field_en[FLD_L4_SRC] = 1'b1;
      profile.field_en[FLD_L4_DST] = 1'b1;
      profile.src_prefix = 8'd128;
      profile.dst_prefix = 8'd128;
    end else if (bank == 1) begin
      profile.field_en[FLD_IN_PORT] = 1'b1;
      profile.field_en[FLD_IP_DST] = 1'b1;
      profile.dst_prefix = 8'd120;
    end else if (bank == 2) begin
      profile.field_en[FLD_ETH_DST] = 1'b1;
      profile.field_en[FLD_VLAN_ID] = 1'b1;
      profile.field_en[FLD_TUN_VNI] = 1'b1;
    end else if (bank == 3) begin
      profile.field_en[FLD_IP_SRC] = 1'b1;
      profile.field_en[FLD_IP_PROTO] = 1'b1;
      profile.field_en[FLD_IP_LABEL] = 1'b1;
      profile.src_prefix = 8'd112;
    end else begin
      profile.field_en[FLD_IP_DST] = 1'b1;
      profile.field_en[FLD_L4_DST] = 1'b1;
      profile.dst_prefix = 8'(96 + 8 + 2 * bank);
    end
    return profile;
  endfunction

  function automatic inv_key_t key_of(input inv_frame_spec_t spec, input int unsigned port);
    /* verilator no_inline_task */
    inv_parse_t parsed;
    parsed = parse_frame(build_frame(spec), port);
    return parsed.key;
  endfunction

  // random flows, actions, keys and masks on one seeded stream
  class inv_stimulus;
    inv_rng rng;

    function new(bit [31:0] seed);
      rng = new(seed);
    endfunction

    // a TCP or UDP flow with random addresses, ports and tags
    function inv_frame_spec_t random_flow(int unsigned tag_percent);
      inv_frame_spec_t spec;
      spec = default_spec();
      spec.eth_dst = {40'h02_00_00_00_10, 8'(rng.below(16))};
      spec.eth_src = {16'h0200, rng.next()};
      if (rng.chance(tag_percent)) begin
        spec.tags = rng.chance(20) ? 2 : 1;
        spec.outer_tpid = rng.chance(30) ? TPID_STAG : TPID_CTAG;
        spec.outer_tci = {3'(rng.next()), 1'b0, 12'(rng.below(8) + 1)};
        spec.inner_tci = 16'(rng.next());
      end
      spec.ip_src = {8'd10, 8'(rng.below(4)), 16'(rng.next())};
      spec.ip_dst = {8'd10, 8'(4 + rng.below(4)), 8'(rng.below(4)), 8'(rng.next())};
      spec.proto  = rng.chance(60) ? PROTO_TCP : PROTO_UDP;
      spec.tos    = 8'(rng.next());
      spec.ttl    = 8'(2 + rng.below(250));
      spec.l4_src = 16'(rng.next());
      spec.l4_dst = 16'(rng.below(1024));
      return spec;
    endfunction

    // forward with a random set of rewrites, pushes only when allowed
    function inv_action_t random_action(bit allow_push);
      inv_action_t action;
      action             = forward_action(rng.below(256));
      action.set_eth_src = rng.chance(20);
      action.eth_src     = {16'h0200, rng.next()};
      action.set_eth_dst = rng.chance(20);
      action.eth_dst     = {16'h0200, rng.next()};
      action.set_ip_src  = rng.chance(25);
      action.ip_src      = rng.next();
      action.set_ip_dst  = rng.chance(25);
      action.ip_dst      = rng.next();
      action.set_dscp    = rng.chance(20);
      action.dscp        = 6'(rng.next());
      action.set_l4_src  = rng.chance(20);
      action.l4_src      = 16'(rng.next());
      action.set_l4_dst  = rng.chance(20);
      action.l4_dst      = 16'(rng.next());
      action.dec_ttl     = rng.chance(25);
      action.vlan_tci    = 16'(rng.next());
      case (rng.below(
          allow_push ? 4 : 3
      ))
        0: action.vlan_op = VLAN_SET;
        1: action.vlan_op = VLAN_POP;
        2: action.vlan_op = VLAN_KEEP;
        default: action.vlan_op = VLAN_PUSH;
      endcase
      return action;
    endfunction

    // any action word but the reserved kind
    function inv_action_t any_action();
      inv_action_t action;
      action = inv_action_t'(rng.wide());
      if (action.kind == 2'd3) action.kind = ACT_FORWARD;
      return action;
    endfunction

    // IPv6 addresses under 2001:db8::/32, varied in their leading, middle
    // and last words so that every prefix length tells some of them apart
    function bit [127:0] ipv6_address(int unsigned net);
      return {32'h2001_0DB8, 16'(net + rng.below(4)), 48'h0, 16'(rng.below(4)),
              16'(rng.below(16))};
    endfunction

    // keys of a small universe, so that random keys hit often; one in
    // four is IPv6, some are tunneled
    function inv_key_t random_key();
      inv_key_t value;
      bit ipv6;
      value = '0;
      ipv6 = rng.chance(25);
      value.in_port  = 16'(rng.below(4));
      value.tun_vni  = rng.chance(20) ? 24'(1 + rng.below(3)) : 24'h0;
      value.eth_src  = {40'h02_00_00_00_00, 8'(rng.below(8))};
      value.eth_dst  = {40'h02_00_00_00_10, 8'(rng.below(8))};
      value.eth_type = ipv6 ? 16'h86DD : ETYPE_IPV4;
      value.vlan_id  = 12'(rng.below(4));
      value.vlan_pcp = 3'(rng.next());
      if (ipv6) begin
        value.ip_src   = ipv6_address(0);
        value.ip_dst   = ipv6_address(4);
        value.ip_label = 20'(rng.below(4));
      end else begin
        value.ip_src = ipv4_mapped({8'd10, 8'(rng.below(4)), 8'(rng.below(4)), 8'(rng.below(16))});
        value.ip_dst = ipv4_mapped({8'd10, 8'(4 + rng.below(4)), 8'(rng.below(4)),
                                    8'(rng.below(16))});
      end
      value.ip_proto = rng.chance(50) ? PROTO_TCP : PROTO_UDP;
      value.ip_tos   = 6'(rng.below(4));
      value.l4_src   = 16'(rng.below(16));
      value.l4_dst   = 16'(rng.below(16));
      value.flags.header_malformed = rng.chance(50);
      value.flags.tunnel = (value.tun_vni != 0);
      value.flags.user = rng.chance(10) ? 3'(rng.next()) : 3'h0;
      return value;
    endfunction

    // a key of the same universe with IPv6 addresses and a flow label
    function inv_key_t random_ipv6_key();
      inv_key_t value;
      value = random_key();
      value.eth_type = 16'h86DD;
      value.ip_src   = ipv6_address(0);
      value.ip_dst   = ipv6_address(4);
      value.ip_label = 20'(rng.below(4));
      return value;
    endfunction

    // random over the whole key: IPv6 or IPv4-mapped addresses, any VNI,
    // flow label and flags, the reserved bits zero
    function inv_key_t wide_key();
      inv_key_t value;
      value = inv_key_t'(rng.wide());
      value.reserved = '0;
      if (rng.chance(50)) begin
        value.eth_type = ETYPE_IPV4;
        value.ip_src   = ipv4_mapped(rng.next());
        value.ip_dst   = ipv4_mapped(rng.next());
        value.ip_label = '0;
      end else begin
        value.eth_type = 16'h86DD;
      end
      return value;
    endfunction

    function inv_key_t random_mask();
      logic [NUM_FIELDS-1:0] field_en;
      field_en = '0;
      case (rng.below(
          5
      ))
        0: begin
          field_en[FLD_ETH_TYPE] = 1'b1;
          field_en[FLD_IP_DST]   = 1'b1;
          return field_mask(field_en, 0, 96 + 16 + rng.below(17));
        end
        1: begin
          field_en[FLD_IP_SRC]   = 1'b1;
          field_en[FLD_IP_PROTO] = 1'b1;
          field_en[FLD_L4_DST]   = 1'b1;
          return field_mask(field_en, 96 + 24, 0);
        end
        2: return full_mask();
        3: begin
          field_en[FLD_TUN_VNI]  = 1'b1;
          field_en[FLD_IP_SRC]   = 1'b1;
          field_en[FLD_IP_LABEL] = 1'b1;
          return field_mask(field_en, 32 + rng.below(97), 0);
        end
        default: return inv_key_t'(rng.wide() & rng.wide() & rng.wide() & rng.wide());
      endcase
    endfunction
  endclass

endpackage
