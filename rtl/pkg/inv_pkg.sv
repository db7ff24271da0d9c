// =============================================================================
// inv_pkg.sv : shared types, widths and functions
// =============================================================================

package inv_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // defaults, overridden per build by the top-level parameters
  localparam int unsigned NUM_BANKS_DEF       = 4;
  localparam int unsigned BANK_ENTRIES_DEF    = 8192;
  localparam int unsigned TCAM_ENTRIES_DEF    = 512;
  localparam int unsigned TCAM_SLICE_BITS_DEF = 8;

  // limits that size every shared field
  localparam int unsigned MAX_BANKS        = 8;
  localparam int unsigned MAX_BANK_ENTRIES = 16384;
  localparam int unsigned MAX_TCAM_ENTRIES = 2048;
  localparam int unsigned MAX_RULE_IDS     = MAX_BANKS * MAX_BANK_ENTRIES + MAX_TCAM_ENTRIES;

  localparam int unsigned WAYS          = 4;
  localparam int unsigned STASH_ENTRIES = 8;
  localparam int unsigned NUM_PORTS     = 2;

  localparam int unsigned KEY_W       = 512;
  localparam int unsigned RULE_ID_W   = 18;
  localparam int unsigned PRIO_W      = 16;
  localparam int unsigned BANK_W      = 3;
  localparam int unsigned TSLOT_W     = 11;
  localparam int unsigned ROW_W       = 11;
  localparam int unsigned SEQ_W       = 8;
  localparam int unsigned SRC_W       = 1;
  localparam int unsigned META_W      = 32;
  localparam int unsigned TIMEOUT_W   = 16;
  localparam int unsigned LEN_W       = 14;
  localparam int unsigned QUEUE_W     = 8;
  localparam int unsigned TAG_W       = 16;
  localparam int unsigned CNT_W       = 64;

  localparam int unsigned BEAT_W      = 512;
  localparam int unsigned KEEP_W      = BEAT_W / 8;
  localparam int unsigned TUSER_W     = 1 + RULE_ID_W;

  // frame limits, in stream bytes without FCS
  localparam int unsigned MIN_FRAME_BYTES = 60;
  localparam int unsigned MAX_FRAME_BYTES = 9216;

  // ===========================================================================
  // Pipeline timing, in cycles
  // ===========================================================================

  // key at a sub-unit's input in cycle t is looked up (RAMs addressed,
  // stash and valid bits sampled) in cycle t + LOOKUP_STAGE
  localparam int unsigned LOOKUP_STAGE   = 3;
  // sub-unit input to registered per-bank hit
  localparam int unsigned EXACT_LAT      = 9;
  // sub-unit input to registered ternary winner
  localparam int unsigned TCAM_LAT       = 12;
  // inv_lookup key input to registered result, at every parameter point
  localparam int unsigned LOOKUP_LATENCY = 20;
  // rx beat in cycle t leaves inv_ingress on beat_o in cycle t + INGRESS_BEAT_LAT
  localparam int unsigned INGRESS_BEAT_LAT = 2;
  // a frame's key leaves inv_ingress this many cycles after its first beat,
  // ten parse stages and the key extraction later
  localparam int unsigned INGRESS_KEY_LAT  = 12;
  // key arbiter: key in cycle t is issued by cycle t + ARB_MAX_LAT at line rate
  localparam int unsigned ARB_MAX_LAT      = 2;
  // a result reaches inv_edit at most this many cycles after its frame's first
  // rx beat, under line-rate input
  localparam int unsigned RESULT_DEADLINE  = INGRESS_KEY_LAT + ARB_MAX_LAT + LOOKUP_LATENCY + 1;

  // ===========================================================================
  // Key
  // ===========================================================================

  typedef struct packed {
    logic [2:0] user;
    logic       parse_incomplete;
    logic       tunnel;
    logic       vlan_tagged;
    logic       ip_fragment;
    logic       header_malformed;
  } inv_key_flags_t;

  // IPv4 addresses are carried in IPv4-mapped form (::ffff:a.b.c.d)
  typedef struct packed {
    logic [15:0]    in_port;
    logic [23:0]    tun_vni;
    logic [47:0]    eth_src;
    logic [47:0]    eth_dst;
    logic [15:0]    eth_type;
    logic [11:0]    vlan_id;
    logic [2:0]     vlan_pcp;
    logic [127:0]   ip_src;
    logic [127:0]   ip_dst;
    logic [7:0]     ip_proto;
    logic [5:0]     ip_tos;
    logic [19:0]    ip_label;
    logic [15:0]    l4_src;
    logic [15:0]    l4_dst;
    inv_key_flags_t flags;
    logic [14:0]    reserved;
  } inv_key_t;

  localparam int unsigned IP_ADDR_W = 128;

  // IPv4-mapped IPv6 address of an IPv4 address
  localparam logic [95:0] IPV4_MAPPED_PREFIX = 96'h0000_0000_0000_0000_0000_FFFF;

  // field numbers, as used by the profile field-enable bitmap; the numbers
  // of the twelve OpenFlow fields and the flags are those of release 1.0
  typedef enum logic [3:0] {
    FLD_IN_PORT  = 4'd0,
    FLD_ETH_SRC  = 4'd1,
    FLD_ETH_DST  = 4'd2,
    FLD_ETH_TYPE = 4'd3,
    FLD_VLAN_ID  = 4'd4,
    FLD_VLAN_PCP = 4'd5,
    FLD_IP_SRC   = 4'd6,
    FLD_IP_DST   = 4'd7,
    FLD_IP_PROTO = 4'd8,
    FLD_IP_TOS   = 4'd9,
    FLD_L4_SRC   = 4'd10,
    FLD_L4_DST   = 4'd11,
    FLD_FLAGS    = 4'd12,
    FLD_TUN_VNI  = 4'd13,
    FLD_IP_LABEL = 4'd14
  } inv_field_e;

  localparam int unsigned NUM_FIELDS = 15;

  // ===========================================================================
  // Mask profile
  // ===========================================================================

  typedef struct packed {
    logic [NUM_FIELDS-1:0] field_en;
    logic [7:0]            src_prefix;
    logic [7:0]            dst_prefix;
    logic [31:0]           seed;
  } inv_profile_t;

  // ===========================================================================
  // Action
  // ===========================================================================

  typedef enum logic [1:0] {
    ACT_FORWARD = 2'd0,
    ACT_DROP    = 2'd1,
    ACT_TO_HOST = 2'd2
  } inv_act_kind_e;

  typedef enum logic [1:0] {
    VLAN_KEEP = 2'd0,
    VLAN_SET  = 2'd1,
    VLAN_PUSH = 2'd2,
    VLAN_POP  = 2'd3
  } inv_vlan_op_e;

  typedef struct packed {
    inv_act_kind_e        kind;
    logic [QUEUE_W-1:0]   queue;
    inv_vlan_op_e         vlan_op;
    logic [15:0]          vlan_tci;
    logic                 set_eth_src;
    logic [47:0]          eth_src;
    logic                 set_eth_dst;
    logic [47:0]          eth_dst;
    logic                 set_ip_src;
    logic [31:0]          ip_src;
    logic                 set_ip_dst;
    logic [31:0]          ip_dst;
    logic                 set_dscp;
    logic [5:0]           dscp;
    logic                 set_l4_src;
    logic [15:0]          l4_src;
    logic                 set_l4_dst;
    logic [15:0]          l4_dst;
    logic                 dec_ttl;
  } inv_action_t;

  localparam int unsigned ACTION_W = $bits(inv_action_t);

  // longest prefix of ip_src and ip_dst in a profile
  localparam int unsigned MAX_PREFIX = IP_ADDR_W;

  // ===========================================================================
  // Lookup request and result
  // ===========================================================================

  // src is the port in the nic variant and zero in the lookup variant
  typedef struct packed {
    logic [SRC_W-1:0]  src;
    logic [SEQ_W-1:0]  seq;
    logic [META_W-1:0] meta;
    inv_key_t          key;
  } inv_key_req_t;

  typedef struct packed {
    logic [SRC_W-1:0]     src;
    logic [SEQ_W-1:0]     seq;
    logic [META_W-1:0]    meta;
    logic                 hit;
    logic [RULE_ID_W-1:0] rule_id;
    logic [PRIO_W-1:0]    prio;
    inv_action_t          action;
    inv_key_t             key;
  } inv_result_t;

  // per-bank exact hit and ternary winner, aligned by inv_lookup
  typedef struct packed {
    logic                 hit;
    logic [RULE_ID_W-1:0] rule_id;
    logic [PRIO_W-1:0]    prio;
  } inv_bank_hit_t;

  typedef struct packed {
    logic                 hit;
    logic [TSLOT_W-1:0]   slot;
    logic [RULE_ID_W-1:0] rule_id;
    logic [PRIO_W-1:0]    prio;
  } inv_tcam_hit_t;

  // ===========================================================================
  // Exact table entry
  // ===========================================================================

  typedef struct packed {
    logic                 valid;
    inv_key_t             key;
    logic [RULE_ID_W-1:0] rule_id;
    logic [PRIO_W-1:0]    prio;
  } inv_exact_entry_t;

  typedef inv_exact_entry_t [WAYS-1:0] inv_bucket_t;

  localparam int unsigned ENTRY_W  = $bits(inv_exact_entry_t);
  localparam int unsigned BUCKET_W = $bits(inv_bucket_t);

  // ===========================================================================
  // Commands, completions and events
  // ===========================================================================

  typedef enum logic [3:0] {
    CMD_NOP          = 4'd0,
    CMD_EXACT_INSERT = 4'd1,
    CMD_EXACT_DELETE = 4'd2,
    CMD_EXACT_MODIFY = 4'd3,
    CMD_TCAM_WRITE   = 4'd4,
    CMD_TCAM_MODIFY  = 4'd5,
    CMD_TCAM_DELETE  = 4'd6,
    CMD_PROFILE_SET  = 4'd7,
    CMD_STATS_READ   = 4'd8
  } inv_opcode_e;

  typedef enum logic [3:0] {
    ST_OK        = 4'd0,
    ST_EXISTS    = 4'd1,
    ST_NOT_FOUND = 4'd2,
    ST_FULL      = 4'd3,
    ST_BUSY      = 4'd4,
    ST_BAD_ARG   = 4'd5
  } inv_status_e;

  typedef struct packed {
    inv_opcode_e          opcode;
    logic [TAG_W-1:0]     tag;
    logic [BANK_W-1:0]    bank;
    logic                 clear;
    logic [RULE_ID_W-1:0] rule_id;
    logic [PRIO_W-1:0]    prio;
    logic [TIMEOUT_W-1:0] timeout;
    logic [TSLOT_W-1:0]   slot;
    logic                 retire_en;
    logic [TSLOT_W-1:0]   retire_slot;
    inv_profile_t         profile;
    inv_key_t             key;
    logic [KEY_W-1:0]     mask;
    inv_action_t          action;
  } inv_cmd_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    inv_opcode_e      opcode;
    inv_status_e      status;
    logic [CNT_W-1:0] data0;
    logic [CNT_W-1:0] data1;
  } inv_cpl_t;

  typedef enum logic [3:0] {
    EVT_NONE   = 4'd0,
    EVT_EXPIRY = 4'd1
  } inv_evt_kind_e;

  typedef struct packed {
    inv_evt_kind_e        kind;
    logic [RULE_ID_W-1:0] rule_id;
    logic [31:0]          info;
  } inv_evt_t;

  // per-rule side effects of a lookup command, carried out by stats and age
  typedef enum logic [1:0] {
    RULE_PREP       = 2'd0,
    RULE_TIMEOUT    = 2'd1,
    RULE_DEACTIVATE = 2'd2
  } inv_rule_op_e;

  typedef struct packed {
    inv_rule_op_e         kind;
    logic [RULE_ID_W-1:0] rule_id;
    logic [TIMEOUT_W-1:0] timeout;
  } inv_rule_op_t;

  // ===========================================================================
  // Statistics
  // ===========================================================================

  typedef enum logic [1:0] {
    FOP_HIT     = 2'd0,
    FOP_MISS    = 2'd1,
    FOP_DISCARD = 2'd2
  } inv_fop_e;

  // one per classified or discarded result, in order per source
  typedef struct packed {
    inv_fop_e             kind;
    logic [RULE_ID_W-1:0] rule_id;
    logic [LEN_W-1:0]     bytes;
  } inv_fop_t;

  typedef enum logic [1:0] {
    HOP_READ       = 2'd0,
    HOP_READ_CLEAR = 2'd1,
    HOP_CLEAR      = 2'd2
  } inv_hop_e;

  typedef struct packed {
    inv_hop_e             kind;
    logic [RULE_ID_W-1:0] rule_id;
  } inv_hop_t;

  // ===========================================================================
  // Packet path
  // ===========================================================================

  typedef enum logic [2:0] {
    DROP_NONE     = 3'd0,
    DROP_RUNT     = 3'd1,
    DROP_MAC_ERR  = 3'd2,
    DROP_OVERSIZE = 3'd3,
    DROP_NOT_READY = 3'd4
  } inv_in_drop_e;

  // beat written into a port's delay line; drop is valid on the last beat
  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              first;
    logic              last;
    logic [SEQ_W-1:0]  seq;
    inv_in_drop_e      drop;
  } inv_beat_t;

  typedef enum logic [2:0] {
    EXC_MISS        = 3'd1,
    EXC_TO_HOST     = 3'd2,
    EXC_TTL         = 3'd3,
    EXC_TUNNEL_EDIT = 3'd4,
    EXC_REACH       = 3'd5
  } inv_exc_reason_e;

  // header of an exception record: a key beat, then a metadata beat, then
  // up to two frame beats
  typedef struct packed {
    inv_exc_reason_e      reason;
    logic [SRC_W-1:0]     port;
    logic [SEQ_W-1:0]     seq;
    logic                 hit;
    logic [RULE_ID_W-1:0] rule_id;
    logic [LEN_W-1:0]     length;
  } inv_exc_meta_t;

  typedef struct packed {
    inv_exc_meta_t meta;
    inv_key_t      key;
  } inv_exc_hdr_t;

  localparam int unsigned EXC_HDR_BEATS = 2;

  // per-port counter increments, one-cycle pulses
  typedef struct packed {
    logic             frame_in;
    logic [LEN_W-1:0] bytes_in;
    logic             hit;
    logic             miss;
    logic             drop_runt;
    logic             drop_mac_err;
    logic             drop_oversize;
    logic             drop_not_ready;
    logic             drop_late;
    logic             drop_output_full;
    logic             drop_action;
    logic             drop_ttl;
    logic             drop_miss;
    logic             exc_sent;
    logic             exc_refused;
    logic             edit_host;
  } inv_port_cnt_t;

  // ===========================================================================
  // Configuration from the register file
  // ===========================================================================

  typedef struct packed {
    logic [NUM_PORTS-1:0]              miss_to_queue;
    logic [NUM_PORTS-1:0][QUEUE_W-1:0] miss_queue;
    logic [NUM_PORTS-1:0][15:0]        token_period;
    logic [NUM_PORTS-1:0][3:0]         token_burst;
    logic [NUM_PORTS-1:0]              token_write;
    logic [31:0]                       age_tick;
    logic [3:0]                        reserve;
  } inv_cfg_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  function automatic int unsigned clog2_min1(input int unsigned value);
    return (value <= 1) ? 1 : unsigned'($clog2(value));
  endfunction

  function automatic int unsigned rule_ids(input int unsigned num_banks,
                                           input int unsigned bank_entries,
                                           input int unsigned tcam_entries);
    return num_banks * bank_entries + tcam_entries;
  endfunction

  // bucket rows per half table
  function automatic int unsigned bank_rows(input int unsigned bank_entries);
    return bank_entries / (2 * WAYS);
  endfunction

  // every way of a bucket holds an entry
  function automatic logic bucket_full(input inv_bucket_t row);
    logic full;
    full = 1'b1;
    for (int unsigned way = 0; way < WAYS; way++) begin
      full = full && row[way].valid;
    end
    return full;
  endfunction

  // lowest free way of a bucket, 0 when it is full
  function automatic logic [$clog2(WAYS)-1:0] bucket_free_way(input inv_bucket_t row);
    logic [$clog2(WAYS)-1:0] free_way;
    free_way = '0;
    for (int unsigned way = WAYS; way > 0; way--) begin
      if (!row[way-1].valid) begin
        free_way = ($clog2(WAYS))'(way - 1);
      end
    end
    return free_way;
  endfunction

  // CRC-32C, reflected polynomial, fed MSB of the data first, no final xor
  localparam logic [31:0] CRC32C_POLY = 32'h82F6_3B78;

  function automatic logic [31:0] crc32c_step(input logic [31:0] crc,
                                              input logic        data_bit);
    logic feedback;
    feedback = crc[0] ^ data_bit;
    return (crc >> 1) ^ (feedback ? CRC32C_POLY : 32'h0);
  endfunction

  // bit-serial reference over the whole key, as the specification gives it
  function automatic logic [31:0] crc32c_key(input logic [31:0] seed,
                                             input inv_key_t    key);
    logic [31:0] acc;
    acc = seed;
    for (int bit_idx = KEY_W - 1; bit_idx >= 0; bit_idx--) begin
      acc = crc32c_step(acc, key[bit_idx]);
    end
    return acc;
  endfunction

  // The same CRC as a linear map over {seed, key}. Each result bit is the
  // XOR of the input bits its mask selects, which synthesis builds as a
  // balanced tree rather than the 512-step chain of the loop above. The
  // masks follow each state bit symbolically through the 512 steps.
  localparam int unsigned CRC_IN_W  = 32 + KEY_W;
  localparam int unsigned CRC_LOW_W = KEY_W / 2;

  typedef logic [CRC_IN_W-1:0] crc_mask_t;

  function automatic crc_mask_t [31:0] crc32c_key_masks();
    crc_mask_t [31:0] state;
    crc_mask_t        feedback;
    for (int unsigned bit_idx = 0; bit_idx < 32; bit_idx++) begin
      state[bit_idx] = crc_mask_t'(1) << (KEY_W + bit_idx);
    end
    for (int bit_idx = KEY_W - 1; bit_idx >= 0; bit_idx--) begin
      feedback = state[0] ^ (crc_mask_t'(1) << bit_idx);
      for (int unsigned out_idx = 0; out_idx < 31; out_idx++) begin
        state[out_idx] = state[out_idx+1] ^ (CRC32C_POLY[out_idx] ? feedback : '0);
      end
      state[31] = CRC32C_POLY[31] ? feedback : '0;
    end
    return state;
  endfunction

  localparam crc_mask_t [31:0] CRC32C_KEY_MASKS = crc32c_key_masks();

  // By linearity the CRC is the XOR of an upper part over the seed and key
  // bits 511:256 and a lower part over key bits 255:0, so a pipeline can
  // build the two parts in one cycle and combine them in the next.
  function automatic logic [31:0] crc32c_key_upper(input logic [31:0]              seed,
                                                   input logic [KEY_W-1:CRC_LOW_W] key_upper);
    logic [31:0] result;
    for (int unsigned out_idx = 0; out_idx < 32; out_idx++) begin
      result[out_idx] = ^({seed, key_upper} &
                          CRC32C_KEY_MASKS[out_idx][CRC_IN_W-1:CRC_LOW_W]);
    end
    return result;
  endfunction

  function automatic logic [31:0] crc32c_key_lower(input logic [CRC_LOW_W-1:0] key_lower);
    logic [31:0] result;
    for (int unsigned out_idx = 0; out_idx < 32; out_idx++) begin
      result[out_idx] = ^(key_lower & CRC32C_KEY_MASKS[out_idx][CRC_LOW_W-1:0]);
    end
    return result;
  endfunction

  // bucket index of half A and half B from the hash
  function automatic logic [ROW_W-1:0] bucket_a(input logic [31:0] hash,
                                                input int unsigned row_bits);
    logic [ROW_W-1:0] mask;
    mask = ROW_W'((32'd1 << row_bits) - 1);
    return hash[ROW_W-1:0] & mask;
  endfunction

  function automatic logic [ROW_W-1:0] bucket_b(input logic [31:0] hash,
                                                input int unsigned row_bits);
    logic [ROW_W-1:0] mask;
    mask = ROW_W'((32'd1 << row_bits) - 1);
    return hash[16+:ROW_W] & mask;
  endfunction

  // ones in the top len bits of a 128-bit address, len above 128 as 128
  function automatic logic [IP_ADDR_W-1:0] prefix_mask(input logic [7:0] len);
    logic [IP_ADDR_W-1:0] mask;
    for (int unsigned bit_idx = 0; bit_idx < IP_ADDR_W; bit_idx++) begin
      mask[IP_ADDR_W-1-bit_idx] = (bit_idx < 32'(len));
    end
    return mask;
  endfunction

  // 512-bit key mask of a profile; the reserved bits are always masked off
  function automatic inv_key_t profile_mask(input inv_profile_t profile);
    inv_key_t mask;
    mask          = '0;
    mask.in_port  = {16{profile.field_en[FLD_IN_PORT]}};
    mask.tun_vni  = {24{profile.field_en[FLD_TUN_VNI]}};
    mask.eth_src  = {48{profile.field_en[FLD_ETH_SRC]}};
    mask.eth_dst  = {48{profile.field_en[FLD_ETH_DST]}};
    mask.eth_type = {16{profile.field_en[FLD_ETH_TYPE]}};
    mask.vlan_id  = {12{profile.field_en[FLD_VLAN_ID]}};
    mask.vlan_pcp = {3{profile.field_en[FLD_VLAN_PCP]}};
    mask.ip_src   = {IP_ADDR_W{profile.field_en[FLD_IP_SRC]}} & prefix_mask(profile.src_prefix);
    mask.ip_dst   = {IP_ADDR_W{profile.field_en[FLD_IP_DST]}} & prefix_mask(profile.dst_prefix);
    mask.ip_proto = {8{profile.field_en[FLD_IP_PROTO]}};
    mask.ip_tos   = {6{profile.field_en[FLD_IP_TOS]}};
    mask.ip_label = {20{profile.field_en[FLD_IP_LABEL]}};
    mask.l4_src   = {16{profile.field_en[FLD_L4_SRC]}};
    mask.l4_dst   = {16{profile.field_en[FLD_L4_DST]}};
    mask.flags    = {8{profile.field_en[FLD_FLAGS]}};
    return mask;
  endfunction

endpackage
