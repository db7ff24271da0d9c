// =============================================================================
// tb_edit.sv : inv_edit unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_edit;

  import inv_pkg::*;
  import inv_parse_pkg::inv_parse_info_t;
  import inv_parse_pkg::IP_NONE;
  import inv_parse_pkg::IP_V4;
  import inv_parse_pkg::IP_V6;
  import inv_parse_pkg::L4_NONE;
  import inv_parse_pkg::L4_TCP;
  import inv_parse_pkg::L4_UDP;
  import inv_tb_pkg::*;

  localparam logic [SRC_W-1:0] PORT = 1'b1;

  // a result arriving this many cycles after the first beat reaches inv_edit
  // meets the deadline
  localparam int DEADLINE = int'(RESULT_DEADLINE) - int'(INGRESS_BEAT_LAT);
  // a result this late misses any head time that allows a 48-cycle latency
  localparam int SURE_LATE = 47;
  // frames whose beats arrive within this span are cut through
  localparam int CT_SPAN = 16;
  localparam int MAX_LATENCY = 48;
  // a result is taken 38 cycles after its frame's first rx beat
  localparam int TAKE = 38 - int'(INGRESS_BEAT_LAT);
  // discard ops waiting from which the port's frames are late and keys shed
  localparam int SHED_OWED = 8;
  // A discard op stops waiting when it enters the port's frame-op queue of
  // 4 ops, which the ports do not show, so 8 are surely waiting only from 12
  // owed at fop_o and surely not below 8.
  localparam int FOP_QUEUE_OPS = 4;
  localparam int SHED_SURE = SHED_OWED + FOP_QUEUE_OPS;
  localparam int WATCHDOG = 400000;

  typedef byte unsigned bytes_t[$];

  // ===========================================================================
  // Random numbers
  // ===========================================================================
  localparam bit [31:0] RNG_SEED = 32'h2545_F491;

  `include "tb_random.svh"

  function automatic inv_key_t random_key();
    inv_key_t key;
    for (int word = 0; word < KEY_W / 32; word++) begin
      key[32*word+:32] = rnd();
    end
    return key;
  endfunction

  // ===========================================================================
  // Byte helpers and checksums
  // ===========================================================================
  function automatic int get16(bytes_t data, int offset);
    return (int'(data[offset]) << 8) | int'(data[offset+1]);
  endfunction

  function automatic void put16(ref bytes_t data, input int offset, input bit [15:0] value);
    data[offset]   = value[15:8];
    data[offset+1] = value[7:0];
  endfunction

  function automatic void put32(ref bytes_t data, input int offset, input bit [31:0] value);
    put16(data, offset, value[31:16]);
    put16(data, offset + 2, value[15:0]);
  endfunction

  function automatic void push16(ref bytes_t data, input bit [15:0] value);
    data.push_back(value[15:8]);
    data.push_back(value[7:0]);
  endfunction

  function automatic void push32(ref bytes_t data, input bit [31:0] value);
    push16(data, value[31:16]);
    push16(data, value[15:0]);
  endfunction

  function automatic bit [31:0] add_bytes(bytes_t data, int start, int count, bit [31:0] sum);
    for (int index = 0; index < count; index += 2) begin
      sum += {data[start+index], (index + 1 < count) ? data[start+index+1] : 8'h00};
    end
    return sum;
  endfunction

  function automatic bit [15:0] fold(bit [31:0] sum);
    while (sum[31:16] != 0) begin
      sum = {16'h0, sum[15:0]} + {16'h0, sum[31:16]};
    end
    return sum[15:0];
  endfunction

  // checksum of an IPv4 header, its checksum field taken as zero
  function automatic bit [15:0] ip_checksum(bytes_t data, int offset, int length);
    bytes_t header;
    for (int index = 0; index < length; index++) begin
      header.push_back(data[offset+index]);
    end
    header[10] = 0;
    header[11] = 0;
    return ~fold(add_bytes(header, 0, length, 0));
  endfunction

  // TCP or UDP checksum of a whole segment, its checksum field taken as zero
  function automatic bit [15:0] l4_checksum(bytes_t segment, bit [31:0] src, bit [31:0] dst,
                                            bit [7:0] proto);
    bytes_t copy;
    bit [31:0] sum;
    int check_at;
    bit [15:0] result;
    copy = segment;
    check_at = (proto == 8'd6) ? 16 : 6;
    copy[check_at] = 0;
    copy[check_at+1] = 0;
    sum = {16'h0, src[31:16]} + {16'h0, src[15:0]} + {16'h0, dst[31:16]} + {16'h0, dst[15:0]}
        + {24'h0, proto} + 32'(copy.size());
    result = ~fold(add_bytes(copy, 0, copy.size(), sum));
    if ((proto == 8'd17) && (result == 0)) begin
      result = 16'hFFFF;
    end
    return result;
  endfunction

  // TCP or UDP checksum over IPv6, the addresses taken from the frame
  function automatic bit [15:0] l4_checksum6(bytes_t segment, bytes_t data, int ip_at,
                                             bit [7:0] proto);
    bytes_t copy;
    bit [31:0] sum;
    int check_at;
    bit [15:0] result;
    copy = segment;
    check_at = (proto == 8'd6) ? 16 : 6;
    copy[check_at] = 0;
    copy[check_at+1] = 0;
    sum = add_bytes(data, ip_at + 8, 32, 0) + {24'h0, proto} + 32'(copy.size());
    result = ~fold(add_bytes(copy, 0, copy.size(), sum));
    if ((proto == 8'd17) && (result == 0)) begin
      result = 16'hFFFF;
    end
    return result;
  endfunction

  function automatic bit is_tag(int ether_type);
    return (ether_type == 'h8100) || (ether_type == 'h88A8);
  endfunction

  // ===========================================================================
  // Parser of the specification, section 3.2
  // ===========================================================================
  typedef struct {
    int tags;
    int ether_type;
    int ip_at;
    bit ipv4;
    bit malformed;
    int ihl;
    int l4_at;
    int proto;
    int fragment_offset;
    bit more_fragments;
    int ttl;
    int total_length;
  } parse_t;

  function automatic parse_t parse(bytes_t data);
    parse_t result;
    int     length;
    length = data.size();
    result = '{default: 0};
    result.ether_type = get16(data, 12);
    if (is_tag(result.ether_type)) begin
      result.tags       = 1;
      result.ether_type = get16(data, 16);
      if (is_tag(result.ether_type)) begin
        result.tags       = 2;
        result.ether_type = get16(data, 20);
      end
    end
    result.ip_at = 14 + 4 * result.tags;
    result.ipv4  = (result.ether_type == 'h0800);
    if (result.ipv4) begin
      result.ihl = data[result.ip_at] & 15;
      if (((data[result.ip_at] >> 4) != 4) || (result.ihl < 5)
          || (result.ip_at + 4 * result.ihl > length)) begin
        result.malformed = 1;
      end else begin
        result.total_length    = get16(data, result.ip_at + 2);
        result.fragment_offset = get16(data, result.ip_at + 6) & 'h1FFF;
        result.more_fragments  = data[result.ip_at+6][5];
        result.ttl             = data[result.ip_at+8];
        result.proto           = data[result.ip_at+9];
        result.l4_at           = result.ip_at + 4 * result.ihl;
        if (result.fragment_offset == 0) begin
          if (((result.proto == 6) && (result.l4_at + 20 > length))
              || ((result.proto == 17) && (result.l4_at + 8 > length))
              || ((result.proto == 1) && (result.l4_at + 4 > length))) begin
            result.malformed = 1;
          end
        end
      end
    end
    return result;
  endfunction

  // Headers as the parser reports them to the editor in the parse summary.
  // The IP and L4 headers are those whose fields are in the key, and the
  // L4 header is one with TCP or UDP ports only.
  typedef struct {
    int tags;
    bit tunnel;
    int ip_version;
    int ip_at;
    int ip_end;
    int l4_proto;
    int l4_at;
    bit malformed;
  } hdrs_t;

  // headers of a frame of the release 1.0 graph
  function automatic hdrs_t headers_of(bytes_t data);
    parse_t info;
    hdrs_t  hdrs;
    info = parse(data);
    hdrs = '{default: 0};
    hdrs.tags = info.tags;
    hdrs.malformed = info.malformed;
    if (info.ether_type == 'h0800) begin
      hdrs.ip_version = 4;
      hdrs.ip_at      = info.ip_at;
      hdrs.ip_end     = info.ip_at + info.total_length;
      if (((info.proto == 6) || (info.proto == 17)) && (info.fragment_offset == 0)) begin
        hdrs.l4_proto = info.proto;
        hdrs.l4_at    = info.l4_at;
      end
    end
    return hdrs;
  endfunction

  // ===========================================================================
  // Frames
  // ===========================================================================
  class Frame;
    int unsigned                     id;
    bit              [    SEQ_W-1:0] seq;
    bytes_t                          data;
    bytes_t                          segment;
    int                              t0;
    int                              last_cycle;
    bit                              drop_mark;
    bit                              has_result;
    int                              res_cycle;
    bit                              on_time;
    bit                              hit;
    bit              [RULE_ID_W-1:0] rule_id;
    inv_action_t                     action;
    inv_key_t                        key;
    hdrs_t                           hdrs;
    bit                              may_late;
    bit                              may_full;
    bit                              measure;
    bit                              held;
    // model
    bit                              forward;
    bytes_t                          expect_out;
    bit              [  QUEUE_W-1:0] tdest;
    bit              [  TUSER_W-1:0] tuser;
    bit                              record;
    inv_exc_reason_e                 reason;
    bit                              drop_action;
    bit                              drop_ttl;
    bit                              drop_miss;
    bit                              edit_host;
    // outcome a directed case is built for: delivered, or the record reason
    bit                              intent;
    bit                              intent_deliver;
    inv_exc_reason_e                 intent_reason;
    bit                              intent_sum_ones;
    // expected frame written by scapy, when the case comes from a file
    bytes_t                          scapy_out;
    // observed
    bit                              classified;
  endclass

  typedef struct {
    int tags;
    bit ipv4;
    int version;
    int ihl;
    int proto;
    int fragment;
    int ttl;
    bit udp_zero;
    int payload;
    bit short_l4;
    int length;
  } shape_t;

  Frame frames[$];

  // build a frame and, for a first fragment, its whole L4 segment
  function automatic void build(Frame frame, shape_t shape);
    bytes_t        data;
    bytes_t        segment;
    bytes_t        header;
    int            ip_at;
    int            carried;
    bit     [31:0] src;
    bit     [31:0] dst;

    for (int index = 0; index < 12; index++) begin
      data.push_back(8'(rnd()));
    end
    for (int tag = 0; tag < shape.tags; tag++) begin
      push16(data, chance(50) ? 16'h8100 : 16'h88A8);
      push16(data, 16'(rnd()));
    end

    if (!shape.ipv4) begin
      push16(data, chance(50) ? 16'h86DD : 16'h0806);
      while (data.size() < shape.length) begin
        data.push_back(8'(rnd()));
      end
      frame.data = data;
      return;
    end

    push16(data, 16'h0800);
    ip_at = data.size();
    src   = rnd();
    dst   = rnd();

    // L4 segment
    case (shape.proto)
      6: begin
        push16(segment, 16'(rnd()));
        push16(segment, 16'(rnd()));
        push32(segment, rnd());
        push32(segment, rnd());
        segment.push_back(8'h50);
        segment.push_back(8'h18);
        push16(segment, 16'(rnd()));
        push16(segment, 16'h0);
        push16(segment, 16'h0);
      end
      17: begin
        push16(segment, 16'(rnd()));
        push16(segment, 16'(rnd()));
        push16(segment, 16'h0);
        push16(segment, 16'h0);
      end
      1: begin
        segment.push_back(8'd8);
        segment.push_back(8'd0);
        push16(segment, 16'h0);
        push32(segment, rnd());
      end
      default: begin
      end
    endcase
    for (int index = 0; index < shape.payload; index++) begin
      segment.push_back(8'(rnd()));
    end
    if (shape.proto == 17) begin
      put16(segment, 4, 16'(segment.size()));
    end
    if ((shape.proto == 6) || ((shape.proto == 17) && !shape.udp_zero)) begin
      put16(segment, (shape.proto == 6) ? 16 : 6, l4_checksum(segment, src, dst, 8'(shape.proto)));
    end else if (shape.proto == 1) begin
      put16(segment, 2, ~fold(add_bytes(segment, 0, segment.size(), 0)));
    end

    // part carried by this frame
    if (shape.fragment == 1) begin
      carried = ((segment.size() / 2) / 8) * 8;
      if (carried < 24) begin
        carried = 24;
      end
    end else begin
      carried = segment.size();
    end

    header.push_back(8'((shape.version << 4) | shape.ihl));
    header.push_back(8'(rnd()));
    push16(header, 16'(4 * shape.ihl + carried));
    push16(header, 16'(rnd()));
    case (shape.fragment)
      0: push16(header, chance(50) ? 16'h4000 : 16'h0000);
      1: push16(header, 16'h2000);
      default: push16(header, {2'b00, 1'(rnd()), 13'(range(1, 1000))});
    endcase
    header.push_back(8'(shape.ttl));
    header.push_back(8'(shape.proto));
    push16(header, 16'h0);
    push32(header, src);
    push32(header, dst);
    while (header.size() < 4 * shape.ihl) begin
      header.push_back(8'(rnd()));
    end
    if ((shape.version == 4) && (shape.ihl >= 5)) begin
      put16(header, 10, ip_checksum(header, 0, 4 * shape.ihl));
    end

    foreach (header[index]) begin
      data.push_back(header[index]);
    end
    if (shape.fragment == 2) begin
      for (int index = 0; index < carried; index++) begin
        data.push_back(8'(rnd()));
      end
    end else begin
      for (int index = 0; index < carried; index++) begin
        data.push_back(segment[index]);
      end
    end
    if (shape.fragment == 1) begin
      frame.segment = segment;
    end
    while (data.size() < 60) begin
      data.push_back(8'h00);
    end
    if (shape.short_l4) begin
      while (data.size() > 60) begin
        void'(data.pop_back());
      end
    end
    frame.data = data;
  endfunction

  // ===========================================================================
  // Parse summary and key of a frame
  // ===========================================================================
  function automatic bit has_ip(hdrs_t hdrs);
    return (hdrs.ip_version != 0) && !hdrs.malformed;
  endfunction

  function automatic bit has_l4(hdrs_t hdrs);
    return has_ip(hdrs) && (hdrs.l4_proto != 0);
  endfunction

  function automatic int hop_byte(Frame frame);
    return frame.data[frame.hdrs.ip_at+((frame.hdrs.ip_version == 6) ? 7 : 8)];
  endfunction

  // Offsets of a header that the frame does not have are left at random,
  // and so are the IP and L4 kinds of a malformed frame, because the
  // editor must not use them.
  function automatic inv_parse_info_t summary_of(Frame frame);
    inv_parse_info_t info;
    hdrs_t           hdrs;
    hdrs             = frame.hdrs;
    info             = inv_parse_info_t'(rnd());
    info.outer_tags  = 2'(hdrs.tags);
    info.tunnel      = hdrs.tunnel;
    info.ip_kind     = (hdrs.ip_version == 4) ? IP_V4 : ((hdrs.ip_version == 6) ? IP_V6 : IP_NONE);
    info.l4_kind     = (hdrs.l4_proto == 6) ? L4_TCP : ((hdrs.l4_proto == 17) ? L4_UDP : L4_NONE);
    if (hdrs.ip_version != 0) begin
      info.ip_offset = 7'(hdrs.ip_at / 2);
    end
    if (hdrs.l4_proto != 0) begin
      info.l4_offset = 7'(hdrs.l4_at / 2);
    end
    info.ttl_low = (hdrs.ip_version != 0) && (hop_byte(frame) <= 1);
    return info;
  endfunction

  // The key's IP and L4 fields are those of the parse, its other fields
  // random.
  function automatic void fill_key(Frame frame);
    hdrs_t hdrs;
    int    at;
    hdrs = frame.hdrs;
    at   = hdrs.ip_at;
    frame.key = random_key();
    frame.key.flags.header_malformed = hdrs.malformed;
    frame.key.flags.tunnel = hdrs.tunnel;
    frame.key.ip_src = '0;
    frame.key.ip_dst = '0;
    frame.key.ip_tos = '0;
    if (has_ip(hdrs) && (hdrs.ip_version == 4)) begin
      frame.key.ip_src = {
        IPV4_MAPPED_PREFIX, frame.data[at+12], frame.data[at+13], frame.data[at+14], frame.data[at+15]
      };
      frame.key.ip_dst = {
        IPV4_MAPPED_PREFIX, frame.data[at+16], frame.data[at+17], frame.data[at+18], frame.data[at+19]
      };
      frame.key.ip_tos = frame.data[at+1][7:2];
    end else if (has_ip(hdrs)) begin
      for (int index = 0; index < 16; index++) begin
        frame.key.ip_src[127-8*index-:8] = frame.data[at+8+index];
        frame.key.ip_dst[127-8*index-:8] = frame.data[at+24+index];
      end
      frame.key.ip_tos = {frame.data[at][3:0], frame.data[at+1][7:6]};
    end
    if (has_l4(hdrs)) begin
      frame.key.l4_src = 16'(get16(frame.data, hdrs.l4_at));
      frame.key.l4_dst = 16'(get16(frame.data, hdrs.l4_at + 2));
    end
  endfunction

  // headers and key of a frame of the release 1.0 graph
  function automatic void parse_frame(Frame frame);
    frame.hdrs = headers_of(frame.data);
    fill_key(frame);
  endfunction

  // a random shape of about the given length
  function automatic shape_t random_shape(int length);
    shape_t shape;
    int     overhead;
    int     pick;
    shape.tags     = below(100) < 50 ? 0 : (below(100) < 60 ? 1 : 2);
    shape.ipv4     = chance(88);
    shape.version  = chance(97) ? 4 : 6;
    shape.ihl      = chance(70) ? 5 : range(6, 15);
    pick           = below(100);
    shape.proto    = pick < 42 ? 6 : (pick < 84 ? 17 : (pick < 92 ? 1 : 47));
    pick           = below(100);
    shape.fragment = pick < 86 ? 0 : (pick < 94 ? 1 : 2);
    shape.ttl      = range(2, 255);
    shape.udp_zero = chance(20);
    shape.short_l4 = 0;
    shape.length   = length;
    overhead       = 14 + 4 * shape.tags + 4 * shape.ihl + 20;
    shape.payload  = (length > overhead) ? length - overhead : 0;
    if (shape.fragment == 1) begin
      shape.payload = shape.payload * 2 + 32;
    end
    if (chance(4)) begin
      // a frame cut inside its TCP or UDP header
      shape.tags     = 0;
      shape.version  = 4;
      shape.ihl      = range(10, 15);
      shape.proto    = chance(50) ? 6 : 17;
      shape.fragment = 0;
      shape.payload  = 0;
      shape.short_l4 = 1;
    end
    return shape;
  endfunction

  function automatic inv_action_t random_action();
    inv_action_t action;
    int          pick;
    action = inv_action_t'(ACTION_W'({rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd()}));
    pick = below(100);
    action.kind = pick < 72 ? ACT_FORWARD : (pick < 88 ? ACT_TO_HOST : ACT_DROP);
    return action;
  endfunction

  // ===========================================================================
  // Model of the editor, sections 5.2 to 5.4 and 6.5
  // ===========================================================================
  logic               cfg_miss_to_queue;
  logic [QUEUE_W-1:0] cfg_miss_queue;

  // Received checksum right, so the model recomputes it in full. A wrong
  // one is updated by equation 3 of RFC 1624, word by word.
  function automatic bit [15:0] update_check(bit [15:0] check, bytes_t received, bytes_t edited,
                                             int from, int count);
    bit [31:0] sum;
    sum = {16'h0, ~check};
    for (int at = from; at < from + count; at += 2) begin
      sum += {16'h0, ~16'(get16(received, at))} + 32'(get16(edited, at));
    end
    return ~fold(sum);
  endfunction

  // bytes of the L4 segment as received, for a first fragment the whole one
  function automatic bytes_t l4_segment(Frame frame);
    bytes_t segment;
    if (frame.segment.size() != 0) begin
      return frame.segment;
    end
    for (int index = frame.hdrs.l4_at; index < frame.hdrs.ip_end; index++) begin
      segment.push_back(frame.data[index]);
    end
    return segment;
  endfunction

  function automatic bit [15:0] segment_check(bytes_t segment, bytes_t data, int ip_at,
                                              int version, int proto);
    bit [31:0] src;
    bit [31:0] dst;
    if (version == 6) begin
      return l4_checksum6(segment, data, ip_at, 8'(proto));
    end
    src = {data[ip_at+12], data[ip_at+13], data[ip_at+14], data[ip_at+15]};
    dst = {data[ip_at+16], data[ip_at+17], data[ip_at+18], data[ip_at+19]};
    return l4_checksum(segment, src, dst, 8'(proto));
  endfunction

  function automatic bytes_t edit_frame(Frame frame);
    bytes_t             out;
    hdrs_t              hdrs;
    inv_action_t        action;
    int                 ip_at;
    int                 l4_at;
    int                 ihl;
    bit                 ip_changed;
    bit                 l4_changed;
    int                 check_at;
    bit                 check_right;
    bytes_t             segment;

    out    = frame.data;
    hdrs   = frame.hdrs;
    action = frame.action;
    ip_at  = hdrs.ip_at;
    l4_at  = hdrs.l4_at;

    if (action.set_eth_dst) begin
      for (int index = 0; index < 6; index++) begin
        out[index] = action.eth_dst[47-8*index-:8];
      end
    end
    if (action.set_eth_src) begin
      for (int index = 0; index < 6; index++) begin
        out[6+index] = action.eth_src[47-8*index-:8];
      end
    end

    if (has_ip(hdrs) && (hdrs.ip_version == 4)) begin
      ihl = frame.data[ip_at] & 15;
      ip_changed = action.set_dscp || action.dec_ttl || action.set_ip_src || action.set_ip_dst;
      if (action.set_dscp) begin
        out[ip_at+1] = {action.dscp, out[ip_at+1][1:0]};
      end
      if (action.dec_ttl) begin
        out[ip_at+8] = out[ip_at+8] - 1;
      end
      if (action.set_ip_src) begin
        put32(out, ip_at + 12, action.ip_src);
      end
      if (action.set_ip_dst) begin
        put32(out, ip_at + 16, action.ip_dst);
      end
      if (ip_changed) begin
        put16(out, ip_at + 10, ip_checksum(out, ip_at, 4 * ihl));
      end
    end else if (has_ip(hdrs)) begin
      // IPv6 has no header checksum and takes no IPv4 address
      if (action.set_dscp) begin
        out[ip_at]   = {out[ip_at][7:4], action.dscp[5:2]};
        out[ip_at+1] = {action.dscp[1:0], out[ip_at+1][5:0]};
      end
      if (action.dec_ttl) begin
        out[ip_at+7] = out[ip_at+7] - 1;
      end
    end

    if (has_l4(hdrs)) begin
      l4_changed = action.set_l4_src || action.set_l4_dst
                || ((hdrs.ip_version == 4) && (action.set_ip_src || action.set_ip_dst));
      if (action.set_l4_src) begin
        put16(out, l4_at, action.l4_src);
      end
      if (action.set_l4_dst) begin
        put16(out, l4_at + 2, action.l4_dst);
      end
      check_at = l4_at + ((hdrs.l4_proto == 6) ? 16 : 6);
      if (l4_changed && !((hdrs.l4_proto == 17) && (hdrs.ip_version == 4)
                          && (get16(frame.data, check_at) == 0))) begin
        segment = l4_segment(frame);
        check_right = (get16(frame.data, check_at) == int'(segment_check(
            segment, frame.data, ip_at, hdrs.ip_version, hdrs.l4_proto)));
        if (check_right) begin
          put16(segment, 0, 16'(get16(out, l4_at)));
          put16(segment, 2, 16'(get16(out, l4_at + 2)));
          put16(out, check_at, segment_check(segment, out, ip_at, hdrs.ip_version,
                                             hdrs.l4_proto));
        end else begin
          bit [15:0] updated;
          updated = update_check(16'(get16(frame.data, check_at)), frame.data, out, l4_at, 4);
          if (hdrs.ip_version == 4) begin
            updated = update_check(updated, frame.data, out, ip_at + 12, 8);
          end
          if ((hdrs.l4_proto == 17) && (updated == 0)) begin
            updated = 16'hFFFF;
          end
          put16(out, check_at, updated);
        end
      end
    end

    case (action.vlan_op)
      VLAN_SET: begin
        if (hdrs.tags != 0) begin
          put16(out, 14, action.vlan_tci);
        end
      end
      VLAN_PUSH: begin
        out.insert(12, action.vlan_tci[7:0]);
        out.insert(12, action.vlan_tci[15:8]);
        out.insert(12, 8'h00);
        out.insert(12, 8'h81);
      end
      VLAN_POP: begin
        if (hdrs.tags != 0) begin
          for (int index = 0; index < 4; index++) begin
            out.delete(12);
          end
        end
      end
      default: begin
      end
    endcase
    return out;
  endfunction

  // Last byte that an edit of the action writes, checksums included, or -1.
  // The L4 checksum counts for every port edit and every IPv4 address edit
  // on a frame with an L4 header.
  function automatic int last_written(Frame frame);
    hdrs_t       hdrs;
    inv_action_t action;
    int          last;
    int          ip_at;
    int          check_end;
    bit          l4_check;
    hdrs   = frame.hdrs;
    action = frame.action;
    ip_at  = hdrs.ip_at;
    last   = -1;
    if (has_ip(hdrs) && (hdrs.ip_version == 4)) begin
      if (action.set_dscp || action.dec_ttl || action.set_ip_src || action.set_ip_dst) begin
        last = greater(last, ip_at + 11);
      end
      if (action.set_ip_src) begin
        last = greater(last, ip_at + 15);
      end
      if (action.set_ip_dst) begin
        last = greater(last, ip_at + 19);
      end
    end else if (has_ip(hdrs)) begin
      if (action.set_dscp) begin
        last = greater(last, ip_at + 1);
      end
      if (action.dec_ttl) begin
        last = greater(last, ip_at + 7);
      end
    end
    if (has_l4(hdrs)) begin
      check_end = hdrs.l4_at + ((hdrs.l4_proto == 6) ? 17 : 7);
      l4_check  = action.set_l4_src || action.set_l4_dst
               || ((hdrs.ip_version == 4) && (action.set_ip_src || action.set_ip_dst));
      if (l4_check) begin
        last = greater(last, check_end);
      end
    end
    return last;
  endfunction

  // fate of a classified frame
  function automatic void model(Frame frame);
    hdrs_t hdrs;
    bit    inner_edit;
    hdrs              = frame.hdrs;
    inner_edit        = frame.action.set_ip_src || frame.action.set_ip_dst || frame.action.set_dscp
                     || frame.action.set_l4_src || frame.action.set_l4_dst || frame.action.dec_ttl;
    frame.forward     = 0;
    frame.record      = 0;
    frame.drop_action = 0;
    frame.drop_ttl    = 0;
    frame.drop_miss   = 0;
    frame.edit_host   = 0;
    if (!frame.hit) begin
      frame.record     = 1;
      frame.reason     = EXC_MISS;
      frame.forward    = cfg_miss_to_queue;
      frame.drop_miss  = !cfg_miss_to_queue;
      frame.expect_out = frame.data;
      frame.tdest      = cfg_miss_queue;
      frame.tuser      = '0;
    end else if ((frame.action.kind != ACT_FORWARD) && (frame.action.kind != ACT_TO_HOST)) begin
      frame.drop_action = 1;
    end else if (frame.key.flags.tunnel && inner_edit) begin
      frame.edit_host = 1;
      frame.record    = 1;
      frame.reason    = EXC_TUNNEL_EDIT;
    end else if (frame.action.dec_ttl && has_ip(hdrs) && (hop_byte(frame) <= 1)) begin
      frame.drop_ttl = 1;
      frame.record   = 1;
      frame.reason   = EXC_TTL;
    end else if (last_written(frame) > 127) begin
      frame.edit_host = 1;
      frame.record    = 1;
      frame.reason    = EXC_REACH;
    end else begin
      frame.forward    = 1;
      frame.expect_out = edit_frame(frame);
      frame.tdest      = frame.action.queue;
      frame.tuser      = {1'b1, frame.rule_id};
      if (frame.action.kind == ACT_TO_HOST) begin
        frame.record = 1;
        frame.reason = EXC_TO_HOST;
      end
    end
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                        clk = 1'b0;
  logic                        rst_n;
  int                          cyc;
  inv_cfg_t                    cfg;
  logic                        beat_valid;
  inv_beat_t                   beat;
  logic                        res_valid;
  inv_result_t                 res;
  logic                        tx_valid;
  logic          [ BEAT_W-1:0] tx_data;
  logic          [ KEEP_W-1:0] tx_keep;
  logic                        tx_last;
  logic          [QUEUE_W-1:0] tx_dest;
  logic          [TUSER_W-1:0] tx_user;
  logic                        tx_ready;
  logic                        exc_hdr_valid;
  inv_exc_hdr_t                exc_hdr;
  logic                        exc_beat_valid;
  logic          [ BEAT_W-1:0] exc_beat_data;
  logic          [ KEEP_W-1:0] exc_beat_keep;
  logic                        exc_beat_last;
  logic                        fop_valid;
  inv_fop_t                    fop;
  logic                        fop_full;
  logic                        shed;
  inv_port_cnt_t               cnt;

  always #1 clk = ~clk;

  inv_edit #(
      .PORT(PORT)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .beat_valid_i    (beat_valid),
      .beat_i          (beat),
      .res_valid_i     (res_valid),
      .res_i           (res),
      .m_axis_tvalid_o (tx_valid),
      .m_axis_tdata_o  (tx_data),
      .m_axis_tkeep_o  (tx_keep),
      .m_axis_tlast_o  (tx_last),
      .m_axis_tdest_o  (tx_dest),
      .m_axis_tuser_o  (tx_user),
      .m_axis_tready_i (tx_ready),
      .exc_hdr_valid_o (exc_hdr_valid),
      .exc_hdr_o       (exc_hdr),
      .exc_beat_valid_o(exc_beat_valid),
      .exc_beat_data_o (exc_beat_data),
      .exc_beat_keep_o (exc_beat_keep),
      .exc_beat_last_o (exc_beat_last),
      .fop_valid_o     (fop_valid),
      .fop_o           (fop),
      .fop_full_i      (fop_full),
      .shed_o          (shed),
      .cnt_o           (cnt)
  );

  always_comb begin
    cfg                      = '0;
    cfg.miss_to_queue[PORT]  = cfg_miss_to_queue;
    cfg.miss_queue[PORT]     = cfg_miss_queue;
    cfg.miss_to_queue[~PORT] = !cfg_miss_to_queue;
    cfg.miss_queue[~PORT]    = ~cfg_miss_queue;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  int unsigned checks;
  int unsigned errors;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR cycle %0d: %s", cyc, what);
    end
  endfunction

  // ===========================================================================
  // Stimulus schedule
  // ===========================================================================
  Frame beat_frame[int];
  int beat_index[int];
  Frame res_frame[int];
  bit shed_seen[int];
  int shed_results;
  bit discard_sent[int];
  int owed_from;
  int owed_high_cycles;
  int owed_low_cycles;
  int owed_late_frames;
  bit pace_beats;
  int last_res_cycle;
  int last_beat_cycle;
  int next_id;
  real line_time;

  typedef enum int {
    RES_ON_TIME,
    RES_LATE,
    RES_MISSING
  } res_mode_e;

  // place a frame's beats and result; returns the first free cycle after it
  function automatic void place(Frame frame, int t0, int gap_percent, res_mode_e mode, int res_low,
                                int res_high, int gap_max = 6, int last_at = 0);
    int beats;
    int cycle;
    int wanted;
    frame.id  = next_id;
    frame.seq = SEQ_W'(next_id);
    next_id++;
    frame.t0 = t0;
    beats    = (frame.data.size() + KEEP_W - 1) / KEEP_W;
    cycle    = t0;
    for (int index = 0; index < beats; index++) begin
      if ((last_at > 0) && (index > 0) && (index == beats - 1)) begin
        cycle = t0 + last_at;
      end
      if (pace_beats && (index > 0)) begin
        int bytes;
        int latest;
        bytes  = (KEEP_W * (index + 1) < frame.data.size()) ? KEEP_W * (index + 1)
                                                            : frame.data.size();
        latest = t0 + int'($ceil(real'(bytes - KEEP_W) * 0.036));
        cycle  = (latest > cycle) ? (chance(70) ? latest : range(cycle, latest)) : cycle;
      end
      if (beat_frame.exists(cycle)) begin
        $fatal(1, "two beats placed in cycle %0d", cycle);
      end
      beat_frame[cycle] = frame;
      beat_index[cycle] = index;
      frame.last_cycle  = cycle;
      cycle++;
      if ((index + 1 < beats) && chance(gap_percent)) begin
        cycle += range(1, gap_max);
      end
    end
    last_beat_cycle  = frame.last_cycle;

    frame.has_result = (mode != RES_MISSING);
    if (frame.has_result) begin
      wanted = (mode == RES_LATE) ? t0 + range(SURE_LATE, SURE_LATE + 30) :
          t0 + range(res_low, res_high);
      if (wanted <= last_res_cycle) begin
        wanted = last_res_cycle + 1;
      end
      if ((wanted > t0 + DEADLINE) && (wanted < t0 + SURE_LATE)) begin
        wanted = t0 + SURE_LATE;
      end
      frame.res_cycle = wanted;
      frame.on_time   = (wanted <= t0 + DEADLINE);
      res_frame[wanted] = frame;
      last_res_cycle    = wanted;
    end
    frames.push_back(frame);
  endfunction

  // next first-beat cycle at line rate after a frame starting at t0
  function automatic int line_rate_next(Frame frame);
    line_time = ((line_time > real'(frame.t0)) ? line_time : real'(frame.t0))
              + real'(frame.data.size() + 24) * 0.036;
    return ($ceil(
        line_time
    ) > real'(frame.last_cycle + 1)) ? int'($ceil(
        line_time
    )) : frame.last_cycle + 1;
  endfunction

  function automatic Frame new_frame(int length, bit hit_only);
    Frame frame;
    frame = new();
    build(frame, random_shape(length));
    frame.hit = hit_only ? 1'b1 : chance(85);
    frame.rule_id = frame.hit ? RULE_ID_W'(rnd()) : '0;
    frame.action = frame.hit ? random_action() : '0;
    parse_frame(frame);
    return frame;
  endfunction

  // ===========================================================================
  // Drivers
  // ===========================================================================
  int sink_percent;
  int stall_from;
  int stall_to;
  int fop_full_percent;
  int fop_window_period;
  int fop_window_length;

  always @(negedge clk) begin
    Frame frame;
    int   index;
    int   length;
    beat_valid <= 1'b0;
    beat       <= '0;
    res_valid  <= 1'b0;
    res        <= '0;
    if (rst_n && beat_frame.exists(cyc)) begin
      frame  = beat_frame[cyc];
      index  = beat_index[cyc];
      length = frame.data.size();
      beat_valid <= 1'b1;
      for (int lane = 0; lane < KEEP_W; lane++) begin
        if (index * KEEP_W + lane < length) begin
          beat.data[8*lane+:8] <= frame.data[index*KEEP_W+lane];
          beat.keep[lane]      <= 1'b1;
        end else begin
          beat.data[8*lane+:8] <= 8'(rnd());
        end
      end
      beat.first <= (index == 0);
      beat.last <= ((index + 1) * KEEP_W >= length);
      beat.seq <= frame.seq;
      beat.drop <= (((index + 1) * KEEP_W >= length) && frame.drop_mark) ? DROP_MAC_ERR : DROP_NONE;
    end
    // The key arbiter stops taking the port's keys one cycle after shed_o
    // rises, and a key issued in cycle t brings its result in t + 21.
    if (rst_n && res_frame.exists(cyc) && shed_seen.exists(cyc - int'(LOOKUP_LATENCY) - 2)) begin
      frame = res_frame[cyc];
      frame.has_result = 0;
      shed_results++;
      check(frame.may_late, {"result shed for a frame that must be classified: ", describe(frame)});
    end else if (rst_n && res_frame.exists(cyc)) begin
      frame = res_frame[cyc];
      res_valid   <= 1'b1;
      res.src     <= PORT;
      res.seq     <= frame.seq;
      res.meta    <= META_W'(summary_of(frame));
      res.hit     <= frame.hit;
      res.rule_id <= frame.rule_id;
      res.prio    <= frame.hit ? 16'(rnd()) : '0;
      res.action  <= frame.action;
      res.key     <= frame.key;
    end
    tx_ready <= ((cyc < stall_from) || (cyc >= stall_to)) && chance(sink_percent);
    if (lane_model) begin
      fop_full <= (lane_ops.size() == LANE_DEPTH);
    end else begin
      fop_full <= chance(
          fop_full_percent
      ) || ((fop_window_period != 0) && ((cyc % fop_window_period) < fop_window_length));
    end
  end

  // Statistics lane of the port, as its op FIFO is specified: four entries,
  // a hit leaves in every other cycle and any other op at once.
  localparam int LANE_DEPTH = 4;
  bit                 lane_model;
  bit                 lane_phase;
  inv_fop_e           lane_ops          [$];
  int                 lane_full_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_ops.delete();
      lane_phase <= 1'b0;
    end else if (lane_model) begin
      lane_phase <= !lane_phase;
      if (lane_ops.size() == LANE_DEPTH) begin
        lane_full_cycles++;
      end
      if ((lane_ops.size() != 0) && ((lane_ops[0] != FOP_HIT) || lane_phase)) begin
        void'(lane_ops.pop_front());
      end
      if (fop_valid) begin
        lane_ops.push_back(fop.kind);
      end
    end
  end

  // ===========================================================================
  // Monitors
  // ===========================================================================
  typedef struct {
    bytes_t           data;
    bit [QUEUE_W-1:0] tdest;
    bit [TUSER_W-1:0] tuser;
    int               first_cycle;
  } tx_frame_t;

  typedef struct {
    inv_exc_hdr_t hdr;
    bytes_t       data;
    int           beats;
    bit           keep_ok;
  } record_t;

  tx_frame_t tx_frames      [$];
  tx_frame_t tx_current;
  bit        tx_open;
  inv_fop_t  fops           [$];
  record_t   records        [$];
  record_t   record_current;
  bit        record_open;
  bit        record_more;
  typedef struct {
    int hit;
    int miss;
    int drop_late;
    int drop_output_full;
    int drop_action;
    int drop_ttl;
    int drop_miss;
    int edit_host;
  } totals_t;

  totals_t totals;
  int      last_activity;

  function automatic bit keep_contiguous(logic [KEEP_W-1:0] keep);
    bit seen_zero;
    seen_zero = 0;
    for (int lane = 0; lane < KEEP_W; lane++) begin
      if (!keep[lane]) begin
        seen_zero = 1;
      end else if (seen_zero) begin
        return 0;
      end
    end
    return keep[0];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      check(!tx_valid && !fop_valid && !exc_hdr_valid && !exc_beat_valid,
            "output valid during reset");
    end
    if (rst_n) begin
      // tx
      if (tx_valid && tx_ready) begin
        last_activity = cyc;
        if (!tx_open) begin
          tx_current.data.delete();
          tx_current.tdest       = tx_dest;
          tx_current.tuser       = tx_user;
          tx_current.first_cycle = cyc;
          tx_open                = 1;
        end
        check(keep_contiguous(tx_keep) && (tx_last || (tx_keep == '1)), "tx keep not contiguous");
        check((tx_dest == tx_current.tdest) && (tx_user == tx_current.tuser),
              "tx tdest or tuser changed inside a frame");
        for (int lane = 0; lane < KEEP_W; lane++) begin
          if (tx_keep[lane]) begin
            tx_current.data.push_back(tx_data[8*lane+:8]);
          end
        end
        if (tx_last) begin
          tx_frames.push_back(tx_current);
          tx_open = 0;
        end
      end

      if (shed) begin
        shed_seen[cyc] = 1;
      end

      // frame ops
      if (fop_valid) begin
        last_activity = cyc;
        check(!fop_full, "frame op sent while the op FIFO is full");
        fops.push_back(fop);
        if (fop.kind == FOP_DISCARD) begin
          discard_sent[cyc] = 1;
        end
      end

      // exception records
      if (exc_hdr_valid) begin
        last_activity = cyc;
        check(!record_open, "record header inside a record");
        record_current.hdr = exc_hdr;
        record_current.data.delete();
        record_current.beats   = 0;
        record_current.keep_ok = 1;
        record_open            = 1;
      end
      // inv_excp takes a record's beats in the cycle of its header and the next
      check(!exc_hdr_valid || exc_beat_valid, "record header without its first beat");
      check(!record_more || exc_beat_valid, "record beats not back to back");
      record_more = exc_beat_valid && !exc_beat_last;
      if (exc_beat_valid) begin
        check(record_open, "record beat without header");
        record_current.beats++;
        if (!keep_contiguous(exc_beat_keep) || (!exc_beat_last && (exc_beat_keep != '1))) begin
          record_current.keep_ok = 0;
        end
        for (int lane = 0; lane < KEEP_W; lane++) begin
          if (exc_beat_keep[lane]) begin
            record_current.data.push_back(exc_beat_data[8*lane+:8]);
          end
        end
        if (exc_beat_last) begin
          records.push_back(record_current);
          record_open = 0;
        end
      end

      // counters
      totals.hit += int'(cnt.hit);
      totals.miss += int'(cnt.miss);
      totals.drop_late += int'(cnt.drop_late);
      totals.drop_output_full += int'(cnt.drop_output_full);
      totals.drop_action += int'(cnt.drop_action);
      totals.drop_ttl += int'(cnt.drop_ttl);
      totals.drop_miss += int'(cnt.drop_miss);
      totals.edit_host += int'(cnt.edit_host);
      check(
          (cnt.frame_in == 0) && (cnt.exc_sent == 0) && (cnt.exc_refused == 0)
            && (cnt.drop_runt == 0) && (cnt.drop_mac_err == 0),
          "ingress or exception counter from inv_edit");
      if (cyc > WATCHDOG) begin
        $display("TEST FAILED");
        $fatal(1, "watchdog at cycle %0d", cyc);
      end
    end
    cyc <= cyc + 1;
  end

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  function automatic string describe(Frame frame);
    return $sformatf("frame %0d (seq %0d, %0d bytes, t0 %0d)", frame.id, frame.seq,
                     frame.data.size(), frame.t0);
  endfunction

  function automatic bit same_bytes(bytes_t left, bytes_t right);
    if (left.size() != right.size()) begin
      return 0;
    end
    foreach (left[index]) begin
      if (left[index] != right[index]) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic void first_difference(bytes_t got, bytes_t want);
    int limit;
    limit = (got.size() < want.size()) ? got.size() : want.size();
    for (int index = 0; index < limit; index++) begin
      if (got[index] != want[index]) begin
        $display("  first difference at byte %0d: got %02x want %02x (lengths %0d and %0d)", index,
                 got[index], want[index], got.size(), want.size());
        return;
      end
    end
    $display("  lengths differ: got %0d want %0d", got.size(), want.size());
  endfunction

  int latencies[$];
  int held_latencies[$];
  int dump;

  function automatic int lesser(int left, int right);
    return (left < right) ? left : right;
  endfunction

  function automatic int greater(int left, int right);
    return (left > right) ? left : right;
  endfunction

  // Discard ops owed, replayed over the cycles since the last call. A frame
  // that is not classified owes its discard once its result is taken: when
  // it is due, a late result within the 3 cycles a result may take to be
  // taken, a MAC error on a held frame within the 2 cycles of the ingress
  // checks. The early and late counts bound the specification's freedom. The
  // count is that of cycle c before its own events, and shed_o in c may
  // follow it in c or in c + 1.
  function automatic void check_owed();
    int first;
    int span;
    int early_step[];
    int late_step[];
    int owed_early[];
    int owed_late[];
    int wrong_shed;
    int wrong_frames;
    Frame frame;
    first = owed_from;
    span  = cyc - first + 2;
    if (span < 2) begin
      return;
    end
    early_step = new[span];
    late_step  = new[span];
    owed_early = new[span];
    owed_late  = new[span];
    foreach (early_step[index]) begin
      early_step[index] = 0;
      late_step[index]  = 0;
    end

    // owe events
    foreach (frames[index]) begin
      int due;
      int early;
      int late;
      frame = frames[index];
      if (!frame.has_result || frame.classified) begin
        continue;
      end
      due   = frame.t0 + TAKE;
      early = greater(due, frame.res_cycle);
      late  = greater(due, frame.res_cycle + TAKE - DEADLINE);
      if (frame.drop_mark) begin
        early = greater(early, frame.last_cycle);
        late  = greater(late, frame.last_cycle + 2);
      end
      if ((early >= first) && (early < first + span)) begin
        early_step[early-first]++;
      end
      if ((late >= first) && (late < first + span)) begin
        late_step[late-first]++;
      end
    end

    // running counts
    owed_early[0] = 0;
    owed_late[0]  = 0;
    for (int index = 1; index < span; index++) begin
      int sent;
      sent              = discard_sent.exists(first + index - 1);
      owed_early[index] = owed_early[index-1] + early_step[index-1] - sent;
      owed_late[index]  = owed_late[index-1] + late_step[index-1] - sent;
    end

    // shed_o against the count
    wrong_shed = 0;
    for (int index = 0; index + 1 < span; index++) begin
      bit shed_now;
      bit wrong;
      shed_now = shed_seen.exists(first + index);
      wrong    = 0;
      if (lesser(owed_late[index], owed_late[index+1]) >= SHED_SURE) begin
        owed_high_cycles++;
        wrong = !shed_now;
      end else if (greater(owed_early[index], owed_early[index+1]) < SHED_OWED) begin
        owed_low_cycles++;
        wrong = shed_now;
      end
      if (wrong && (wrong_shed < 5)) begin
        $display("ERROR cycle %0d: shed_o %0d with %0d to %0d discard ops owed", first + index,
                 shed_now, owed_early[index], owed_late[index]);
      end
      wrong_shed += wrong;
    end
    check(wrong_shed == 0, $sformatf(
          "shed_o against discard ops owed wrong in %0d cycles", wrong_shed));

    // frames due with the count at the limit
    wrong_frames = 0;
    foreach (frames[index]) begin
      int due;
      int own;
      frame = frames[index];
      due   = frame.t0 + TAKE;
      if ((due < first) || (due + 1 >= first + span)) begin
        continue;
      end
      own = frame.has_result && !frame.classified &&
          (greater(due, frame.res_cycle + TAKE - DEADLINE) == due);
      if (lesser(owed_late[due-first], owed_late[due-first+1] - own) >= SHED_SURE) begin
        owed_late_frames++;
        if (frame.classified) begin
          wrong_frames++;
          $display("ERROR: %s classified with %0d discard ops owed", describe(frame),
                   owed_late[due-first]);
        end
      end
    end
    check(wrong_frames == 0, $sformatf(
          "%0d frames classified with %0d discard ops owed", wrong_frames, SHED_SURE));
    $display({"discard ops owed: %0d cycles at %0d or more, %0d below %0d, %0d frames due at ",
              "the limit"}, owed_high_cycles, SHED_SURE, owed_low_cycles, SHED_OWED,
             owed_late_frames);
    owed_from = cyc;
  endfunction

  task automatic score();
    int   fop_index;
    int   tx_index;
    int   record_index;
    int   want_hit;
    int   want_miss;
    int   want_late;
    int   want_action;
    int   want_ttl;
    int   want_miss_drop;
    int   want_full;
    int   want_edit_host;
    Frame frame;

    // Completions. Hit and miss ops come in sequence order, and every other
    // result owes exactly one discard op, sent whenever the op queue has room.
    // A frame that may be late is classified when the next op is its own. A
    // missed frame is told apart by its exception record, which carries the
    // sequence number.
    begin
      inv_fop_t kept[$];
      int       discards;
      int       results;
      int       classified;
      int       record_at;
      bit       eligible;
      bit       is_own;
      discards = 0;
      foreach (fops[index]) begin
        if (fops[index].kind == FOP_DISCARD) begin
          discards++;
        end else begin
          kept.push_back(fops[index]);
        end
      end
      fop_index  = 0;
      results    = 0;
      classified = 0;
      record_at  = 0;
      foreach (frames[index]) begin
        frame = frames[index];
        frame.classified = 0;
        if (!frame.has_result) begin
          continue;
        end
        results++;
        eligible = !frame.drop_mark && frame.on_time;
        is_own = (fop_index < kept.size())
               && (kept[fop_index].kind == (frame.hit ? FOP_HIT : FOP_MISS))
               && (kept[fop_index].rule_id == frame.rule_id)
               && (32'(kept[fop_index].bytes) == frame.data.size());
        if (eligible && frame.may_late && !frame.hit) begin
          is_own = is_own && (record_at < records.size())
                 && (records[record_at].hdr.meta.seq == frame.seq) && !records[record_at].hdr.meta.hit;
        end
        if (eligible && !frame.may_late) begin
          check(is_own, {"no matching hit or miss op for ", describe(frame)});
          frame.classified = 1;
        end else if (eligible) begin
          frame.classified = is_own;
        end
        if (frame.classified) begin
          classified++;
          if (fop_index < kept.size()) begin
            fop_index++;
          end
          model(frame);
          record_at += frame.record;
        end
      end
      check(fop_index == kept.size(), $sformatf(
            "%0d hit and miss ops, %0d matched to classified frames", kept.size(), fop_index));
      check(discards == results - classified, $sformatf(
            "%0d discard ops for %0d results and %0d classified frames", discards, results,
            classified));
    end
    check_owed();

    // tx frames in order, output-full drops only where allowed
    tx_index  = 0;
    want_full = 0;
    foreach (frames[index]) begin
      frame = frames[index];
      if (!frame.classified) begin
        continue;
      end
      model(frame);
      if (!frame.forward) begin
        continue;
      end
      if (frame.scapy_out.size() != 0) begin
        check(same_bytes(frame.expect_out, frame.scapy_out), {
              "model and scapy disagree on ", describe(frame)});
        frame.expect_out = frame.scapy_out;
      end
      if ((tx_index < tx_frames.size()) && same_bytes(
              tx_frames[tx_index].data, frame.expect_out
          )) begin
        check(tx_frames[tx_index].tdest == frame.tdest, {"tdest of ", describe(frame)});
        check(tx_frames[tx_index].tuser == frame.tuser, {"tuser of ", describe(frame)});
        if (dump != 0) begin
          $fwrite(dump, "frame ");
          foreach (tx_frames[tx_index].data[byte_index]) begin
            $fwrite(dump, "%02x", tx_frames[tx_index].data[byte_index]);
          end
          $fwrite(dump, "\n");
        end
        if (frame.measure) begin
          latencies.push_back(
              tx_frames[tx_index].first_cycle - (frame.t0 - int'(INGRESS_BEAT_LAT)));
        end
        if (frame.held) begin
          held_latencies.push_back(
              tx_frames[tx_index].first_cycle - (frame.t0 - int'(INGRESS_BEAT_LAT)));
        end
        tx_index++;
      end else if (frame.may_full) begin
        want_full++;
      end else begin
        check(0, {"tx frame differs from the model for ", describe(frame)});
        if (tx_index < tx_frames.size()) begin
          first_difference(tx_frames[tx_index].data, frame.expect_out);
          tx_index++;
        end
      end
    end
    check(tx_index == tx_frames.size(), $sformatf(
          "%0d tx frames, %0d expected", tx_frames.size(), tx_index));

    // exception records of classified frames, in order
    record_index = 0;
    foreach (frames[index]) begin
      frame = frames[index];
      if (!frame.classified || !frame.record) begin
        continue;
      end
      if (record_index >= records.size()) begin
        check(0, {"missing exception record for ", describe(frame)});
        continue;
      end
      begin
        record_t record;
        bytes_t  head;
        record = records[record_index];
        for (
            int byte_index = 0; (byte_index < 128) && (byte_index < frame.data.size()); byte_index++
        ) begin
          head.push_back(frame.data[byte_index]);
        end
        check(record.hdr.meta.reason == frame.reason, {"record reason of ", describe(frame)});
        check(record.hdr.meta.port == PORT, {"record port of ", describe(frame)});
        check(record.hdr.meta.seq == frame.seq, {"record seq of ", describe(frame)});
        check(record.hdr.meta.hit == frame.hit, {"record hit of ", describe(frame)});
        check(record.hdr.meta.rule_id == (frame.hit ? frame.rule_id : '0), {
              "record rule of ", describe(frame)});
        check(32'(record.hdr.meta.length) == frame.data.size(), {
              "record length of ", describe(frame)});
        check(record.hdr.key == frame.key, {"record key of ", describe(frame)});
        check(same_bytes(record.data, head), {"record bytes of ", describe(frame)});
        check(record.beats == ((head.size() > 64) ? 2 : 1), {"record beats of ", describe(frame)});
        check(record.keep_ok, {"record keep of ", describe(frame)});
      end
      record_index++;
    end
    check(record_index == records.size(), $sformatf(
          "%0d records, %0d expected", records.size(), record_index));

    // counters
    want_hit       = 0;
    want_miss      = 0;
    want_late      = 0;
    want_action    = 0;
    want_ttl       = 0;
    want_miss_drop = 0;
    want_edit_host = 0;
    foreach (frames[index]) begin
      frame = frames[index];
      if (frame.classified) begin
        want_hit += frame.hit;
        want_miss += !frame.hit;
        want_action += frame.drop_action;
        want_ttl += frame.drop_ttl;
        want_miss_drop += frame.drop_miss;
        want_edit_host += frame.edit_host;
      end else if (!frame.drop_mark) begin
        want_late++;
      end
    end
    check(totals.hit == want_hit, $sformatf("hits %0d, want %0d", totals.hit, want_hit));
    check(totals.miss == want_miss, $sformatf("misses %0d, want %0d", totals.miss, want_miss));
    check(totals.drop_late == want_late, $sformatf(
          "late drops %0d, want %0d", totals.drop_late, want_late));
    check(totals.drop_action == want_action, $sformatf(
          "action drops %0d, want %0d", totals.drop_action, want_action));
    check(totals.drop_ttl == want_ttl, $sformatf(
          "TTL drops %0d, want %0d", totals.drop_ttl, want_ttl));
    check(totals.drop_miss == want_miss_drop, $sformatf(
          "miss drops %0d, want %0d", totals.drop_miss, want_miss_drop));
    check(totals.drop_output_full == want_full, $sformatf(
          "output-full drops %0d, want %0d", totals.drop_output_full, want_full));
    check(totals.edit_host == want_edit_host, $sformatf(
          "edit-host frames %0d, want %0d", totals.edit_host, want_edit_host));
    $display("frames %0d: hits %0d misses %0d late %0d output-full %0d action %0d ttl %0d miss-drop %0d edit-host %0d records %0d",
             frames.size(), want_hit, want_miss, want_late, want_full, want_action, want_ttl,
             want_miss_drop, want_edit_host, records.size());
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================

  // line-rate traffic of frames with lengths in [low, high]
  task automatic line_rate_traffic(int count, int low, int high, int gap_percent, int drop_percent,
                                   bit may_late, bit may_full, bit measure, int gap_max = 6);
    int   t0;
    Frame frame;
    t0 = (last_beat_cycle > cyc + 40) ? last_beat_cycle + 1 : cyc + 40;
    for (int index = 0; index < count; index++) begin
      frame           = new_frame(range(low, high), 0);
      frame.drop_mark = chance(drop_percent);
      frame.may_late  = may_late;
      frame.may_full  = may_full;
      place(frame, t0, gap_percent, RES_ON_TIME, 16, DEADLINE, gap_max);
      frame.measure = measure && (frame.last_cycle - frame.t0 <= CT_SPAN) && !frame.drop_mark;
      t0 = line_rate_next(frame);
    end
  endtask

  task automatic wait_idle(int quiet);
    int end_cycle;
    end_cycle = (last_res_cycle > last_beat_cycle) ? last_res_cycle : last_beat_cycle;
    while ((cyc < end_cycle + 10) || (cyc < last_activity + quiet)) begin
      @(negedge clk);
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  string test_name;

  task automatic test_line_rate();
    line_rate_traffic(600, 60, 1400, 0, 0, 0, 0, 1);
    wait_idle(500);
  endtask

  // beats paced by the wire as the rx timing allows, most at their latest
  // cycle, results up to the deadline: nothing late, one latency
  task automatic test_paced();
    pace_beats = 1;
    line_rate_traffic(800, 60, 700, 0, 3, 0, 0, 1);
    wait_idle(500);
    check(totals.drop_late == 0, $sformatf("%0d late drops of paced frames", totals.drop_late));
  endtask

  // Three-beat frames whose last beat comes W_CT = 34 cycles after the first
  // are cut through, at the one latency. One cycle later they are held
  // until their last beat, so they leave later.
  localparam int CT_WINDOW = 34;

  task automatic test_ct_window();
    Frame frame;
    int   t0;
    t0 = cyc + 40;
    for (int index = 0; index < 60; index++) begin
      do begin
        frame = new_frame(range(129, 192), 1);
      end while (frame.data.size() <= 2 * KEEP_W);
      frame.action.kind = ACT_FORWARD;
      place(frame, t0, 0, RES_ON_TIME, 16, DEADLINE, 6, CT_WINDOW + (index % 2));
      frame.measure = (index % 2 == 0);
      frame.held    = (index % 2 == 1);
      t0 = frame.last_cycle + range(1, 8);
      line_time = real'(t0);
    end
    wait_idle(500);
  endtask

  task automatic test_store_forward();
    // long frames, some with a MAC error on the last beat, mixed with short ones
    line_rate_traffic(40, 60, 400, 0, 10, 0, 0, 0);
    line_rate_traffic(60, 1800, 9216, 10, 30, 0, 0, 0);
    line_rate_traffic(40, 60, 1200, 30, 25, 0, 0, 0);
    // short frames whose beats are far apart
    line_rate_traffic(40, 65, 260, 60, 25, 0, 0, 0, 40);
    wait_idle(3000);
  endtask

  task automatic test_late();
    int t0;
    Frame frame;
    res_mode_e mode;
    line_rate_traffic(30, 60, 300, 0, 0, 0, 0, 0);
    // bursts of short frames beyond line rate, with late and missing results
    t0 = last_beat_cycle + 20;
    for (int burst = 0; burst < 30; burst++) begin
      for (int index = 0; index < range(2, 10); index++) begin
        frame = new_frame(range(60, 200), 0);
        frame.drop_mark = chance(5);
        frame.may_late = 1;
        case (below(
            10
        ))
          0, 1: mode = RES_LATE;
          2: mode = RES_MISSING;
          default: mode = RES_ON_TIME;
        endcase
        place(frame, t0, 0, mode, 18, DEADLINE);
        t0 = frame.last_cycle + 1;
      end
      t0 += range(30, 120);
      line_time = real'(t0);
    end
    line_rate_traffic(30, 60, 300, 0, 0, 0, 0, 0);
    wait_idle(1000);
  endtask

  task automatic test_output_full();
    sink_percent = 100;
    stall_from   = cyc + 200;
    stall_to     = cyc + 9000;
    line_rate_traffic(150, 60, 9216, 5, 10, 0, 1, 0);
    line_rate_traffic(200, 60, 600, 0, 5, 0, 1, 0);
    wait_idle(3000);
  endtask

  task automatic test_jumbo();
    Frame frame;
    int   t0;
    t0 = cyc + 40;
    for (int index = 0; index < 12; index++) begin
      shape_t shape;
      frame = new();
      shape = '{
          tags: below(3),
          ipv4: 1,
          version: 4,
          ihl: 5,
          proto: 17,
          fragment: 0,
          ttl: 64,
          udp_zero: 0,
          payload: 0,
          short_l4: 0,
          length: 9216
      };
      shape.payload = 9216 - 14 - 4 * shape.tags - 20 - 8;
      build(frame, shape);
      frame.hit                        = 1;
      frame.rule_id                    = RULE_ID_W'(rnd());
      frame.action                     = random_action();
      frame.action.kind                = ACT_FORWARD;
      frame.action.vlan_op             = VLAN_PUSH;
      frame.action.set_ip_src          = 0;
      frame.action.set_ip_dst          = 0;
      frame.action.set_l4_src          = 0;
      frame.action.set_l4_dst          = 0;
      parse_frame(frame);
      place(frame, t0, 0, RES_ON_TIME, 20, DEADLINE);
      t0 = line_rate_next(frame);
    end
    wait_idle(2000);
    check(totals.drop_output_full == 0, "jumbo frames dropped as output-full");
  endtask

  task automatic test_miss_policy();
    cfg_miss_to_queue = 1'b1;
    for (int phase = 0; phase < 4; phase++) begin
      Frame frame;
      int   t0;
      t0 = cyc + 40;
      for (int index = 0; index < 80; index++) begin
        frame         = new_frame(range(60, 500), 0);
        frame.hit     = chance(30);
        frame.rule_id = frame.hit ? RULE_ID_W'(rnd()) : '0;
        frame.action  = frame.hit ? random_action() : '0;
        place(frame, t0, 0, RES_ON_TIME, 16, DEADLINE);
        t0 = line_rate_next(frame);
      end
      wait_idle(300);
      score();
      frames.delete();
      tx_frames.delete();
      fops.delete();
      records.delete();
      totals = '{default: 0};
      cfg_miss_to_queue = !cfg_miss_to_queue;
      cfg_miss_queue    = 8'(rnd());
    end
  endtask

  task automatic test_action_ttl();
    Frame frame;
    int   t0;
    t0 = cyc + 40;
    for (int index = 0; index < 300; index++) begin
      shape_t shape;
      frame = new();
      shape = random_shape(range(60, 300));
      shape.ttl = range(0, 3);
      build(frame, shape);
      frame.hit = 1;
      frame.rule_id = RULE_ID_W'(rnd());
      frame.action = random_action();
      frame.action.dec_ttl = chance(80);
      parse_frame(frame);
      place(frame, t0, 0, RES_ON_TIME, 16, DEADLINE);
      t0 = line_rate_next(frame);
    end
    wait_idle(500);
  endtask

  task automatic test_push_burst();
    Frame frame;
    int   t0;
    line_rate_traffic(20, 60, 300, 0, 0, 0, 0, 0);
    t0 = last_beat_cycle + 60;
    for (int burst = 0; burst < 24; burst++) begin
      for (int index = 0; index < 8; index++) begin
        do begin
          frame = new_frame(60, 1);
        end while (frame.data.size() > KEEP_W);
        frame.action.kind = ACT_FORWARD;
        frame.action.vlan_op = (burst % 3 == 0) ? VLAN_PUSH : inv_vlan_op_e'(below(4));
        frame.may_late = 1;
        // every fourth burst misses, so each frame raises a record
        if (burst % 4 == 1) begin
          frame.hit     = 0;
          frame.rule_id = '0;
          frame.action  = '0;
        end
        place(frame, t0, 0, RES_ON_TIME, 20, 20);
        t0++;
      end
      t0 += range(20, 100);
      line_time = real'(t0);
    end
    line_rate_traffic(20, 60, 300, 0, 0, 0, 0, 0);
    wait_idle(500);
  endtask

  task automatic test_fop_full();
    // the op FIFO stays full for 40 cycles of every 150
    fop_window_period = 150;
    fop_window_length = 40;
    fop_full_percent  = 30;
    line_rate_traffic(400, 60, 120, 0, 5, 1, 0, 0);
    wait_idle(1000);
  endtask

  // reset in mid traffic, then traffic checked from a clean start
  task automatic test_reset_mid();
    line_rate_traffic(200, 60, 3000, 5, 5, 0, 0, 0);
    repeat (range(2000, 4000)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    beat_frame.delete();
    beat_index.delete();
    res_frame.delete();
    frames.delete();
    repeat (4) @(posedge clk);
    tx_frames.delete();
    fops.delete();
    records.delete();
    tx_open     = 0;
    record_open = 0;
    record_more = 0;
    totals      = '{default: 0};
    @(negedge clk);
    rst_n     = 1'b1;
    owed_from = cyc;
    discard_sent.delete();
    last_res_cycle  = cyc;
    last_beat_cycle = cyc;
    line_time       = real'(cyc);
    line_rate_traffic(300, 60, 1500, 0, 5, 0, 0, 1);
    wait_idle(1000);
  endtask

  // directed header shapes for the rewrites and checksums
  task automatic test_checksum();
    Frame frame;
    int   t0;
    t0 = cyc + 40;
    for (int index = 0; index < 600; index++) begin
      shape_t shape;
      int     kind;
      kind           = below(6);
      shape          = random_shape(range(60, 300));
      shape.version  = 4;
      shape.ipv4     = 1;
      shape.short_l4 = 0;
      shape.fragment = 0;
      shape.udp_zero = 0;
      case (kind)
        0: shape.proto = 17;
        1: begin
          shape.tags  = 2;
          shape.ihl   = range(12, 15);
          shape.proto = chance(50) ? 6 : 17;
        end
        2: begin
          shape.proto    = 17;
          shape.udp_zero = 1;
        end
        3: begin
          shape.proto    = chance(50) ? 6 : 17;
          shape.fragment = 1;
          shape.payload  = range(40, 300);
        end
        4: shape.fragment = 2;
        default: shape.proto = 1;
      endcase
      frame = new();
      build(frame, shape);
      frame.hit               = 1;
      frame.rule_id           = RULE_ID_W'(rnd());
      frame.action            = random_action();
      frame.action.kind       = ACT_FORWARD;
      frame.action.set_ip_src = chance(70);
      frame.action.set_ip_dst = chance(70);
      frame.action.set_l4_src = chance(70);
      frame.action.set_l4_dst = chance(70);
      frame.action.set_dscp   = chance(50);
      frame.action.dec_ttl    = chance(50);
      if (kind == 0) begin
        // choose the new source port so that the computed UDP checksum is 0
        parse_t info;
        bytes_t segment;
        bit [31:0] sum;
        bit [31:0] src;
        bit [31:0] dst;
        info = parse(frame.data);
        for (int at = info.l4_at; at < info.ip_at + info.total_length; at++) begin
          segment.push_back(frame.data[at]);
        end
        src = frame.action.set_ip_src ? frame.action.ip_src
                                      : {frame.data[info.ip_at+12], frame.data[info.ip_at+13],
                                         frame.data[info.ip_at+14], frame.data[info.ip_at+15]};
        dst = frame.action.set_ip_dst ? frame.action.ip_dst
                                      : {frame.data[info.ip_at+16], frame.data[info.ip_at+17],
                                         frame.data[info.ip_at+18], frame.data[info.ip_at+19]};
        if (frame.action.set_l4_dst) begin
          put16(segment, 2, frame.action.l4_dst);
        end
        put16(segment, 0, 16'h0);
        put16(segment, 6, 16'h0);
        sum = {16'h0, src[31:16]} + {16'h0, src[15:0]} + {16'h0, dst[31:16]} + {16'h0, dst[15:0]}
            + 32'd17 + 32'(segment.size());
        frame.action.set_l4_src = 1;
        frame.action.l4_src = ~fold(add_bytes(segment, 0, segment.size(), sum));
      end
      parse_frame(frame);
      place(frame, t0, 0, RES_ON_TIME, 16, DEADLINE);
      t0 = line_rate_next(frame);
    end
    wait_idle(500);
  endtask

  // cases written by the scapy script; delivered frames go to a dump for tshark
  function automatic bytes_t hex_bytes(string text);
    bytes_t data;
    for (int index = 0; index + 1 < text.len(); index += 2) begin
      data.push_back(8'(text.substr(index, index + 1).atohex()));
    end
    return data;
  endfunction

  function automatic string folder_of(string path);
    for (int index = path.len() - 1; index >= 0; index--) begin
      if (path[index] == "/") begin
        return path.substr(0, index);
      end
    end
    return "./";
  endfunction

  task automatic test_scapy();
    string path;
    string line;
    string input_hex;
    string action_hex;
    string expect_hex;
    int    handle;
    int    t0;
    Frame  frame;
    path = {folder_of(`__FILE__), "../../tests/cases/edit_rewrite.txt"};
    void'($value$plusargs("cases=%s", path));
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("TEST FAILED");
      $fatal(1, "cannot open %s", path);
    end
    dump = $fopen("edit_rewrite_out.txt", "w");
    t0   = cyc + 40;
    while ($fgets(
        line, handle
    ) != 0) begin
      logic [235:0] action_word;
      if ($sscanf(line, "case %s %s %s", input_hex, action_hex, expect_hex) != 3) begin
        continue;
      end
      action_word = '0;
      for (int index = 0; index < action_hex.len(); index++) begin
        action_word = {action_word[231:0], 4'(action_hex.substr(index, index).atohex())};
      end
      frame = new();
      frame.data = hex_bytes(input_hex);
      frame.scapy_out = hex_bytes(expect_hex);
      frame.hit = 1;
      frame.rule_id = RULE_ID_W'(rnd());
      frame.action = inv_action_t'(action_word[ACTION_W-1:0]);
      parse_frame(frame);
      place(frame, t0, 0, RES_ON_TIME, 16, DEADLINE);
      t0 = line_rate_next(frame);
    end
    $fclose(handle);
    check(frames.size() >= 100, $sformatf("only %0d scapy cases read from %s", frames.size(), path
          ));
    wait_idle(500);
  endtask

  // One-beat frames on every cycle that all take one pushing action, with
  // the sink stalled at random. The ops go first to the statistics lane and
  // then to an op input held full for 300 cycles of every 600. Every frame
  // must be classified or dropped whole as late or output-full, no queue may
  // overflow, and traffic within line rate afterwards must pass untouched.
  // Each frame gets its own rule ID so that the scoreboard can tell whose op
  // it sees.
  task automatic overload_frames(int count, inv_action_t action, int miss_from, int miss_to);
    Frame frame;
    int   t0;
    t0 = (last_beat_cycle > cyc) ? last_beat_cycle + 1 : cyc + 1;
    for (int index = 0; index < count; index++) begin
      frame = new_frame(chance(85) ? 60 : range(65, 128), 1);
      // a stretch of misses raises a record for nearly every frame
      case (((index >= miss_from) && (index < miss_to)) ? 0 : below(20))
        0: begin
          frame.hit     = 0;
          frame.rule_id = '0;
          frame.action  = '0;
        end
        1: begin
          frame.rule_id     = RULE_ID_W'(next_id);
          frame.action      = action;
          frame.action.kind = ACT_TO_HOST;
        end
        default: begin
          frame.rule_id = RULE_ID_W'(next_id);
          frame.action  = action;
        end
      endcase
      frame.drop_mark = (frame.data.size() > KEEP_W) && chance(10);
      frame.may_late  = 1;
      frame.may_full  = 1;
      place(frame, t0, 0, RES_ON_TIME, DEADLINE, DEADLINE);
      t0 = frame.last_cycle + 1;
    end
    while (cyc < last_beat_cycle + 100) begin
      @(negedge clk);
    end
  endtask

  task automatic test_fop_overload();
    inv_action_t action;
    totals_t     earlier;
    action         = random_action();
    action.kind    = ACT_FORWARD;
    action.vlan_op = VLAN_PUSH;
    line_rate_traffic(20, 60, 200, 0, 0, 0, 0, 0);
    lane_model   = 1;
    sink_percent = 40;
    stall_from   = last_beat_cycle + 1500;
    stall_to     = last_beat_cycle + 2500;
    overload_frames(4000, action, 2000, 2300);
    check(totals.drop_late > 100, $sformatf("only %0d late drops against the lane", totals.drop_late));
    check(totals.hit > 1000, $sformatf("only %0d hits against the lane", totals.hit));
    check(lane_full_cycles > 1000, $sformatf(
          "op FIFO full in only %0d cycles", lane_full_cycles));
    check(totals.drop_output_full > 20, $sformatf(
          "only %0d output-full drops under overload", totals.drop_output_full));
    $display("against the lane: %0d hits, %0d late, %0d output-full, op FIFO full in %0d cycles",
             totals.hit, totals.drop_late, totals.drop_output_full, lane_full_cycles);

    earlier           = totals;
    lane_model        = 0;
    fop_window_period = 600;
    fop_window_length = 300;
    overload_frames(3000, action, 0, 0);
    while (cyc < last_beat_cycle + 1500) begin
      @(negedge clk);
    end
    fop_window_period = 0;
    check(totals.drop_late - earlier.drop_late > 1000, $sformatf(
          "only %0d late drops with the op input held full", totals.drop_late - earlier.drop_late));
    check(totals.hit - earlier.hit > 100, $sformatf(
          "only %0d hits with the op input held full", totals.hit - earlier.hit));
    check(shed_results > 0, "no key shed with the op input held full");
    $display("op input held full: %0d hits, %0d late, %0d output-full, %0d results shed",
             totals.hit - earlier.hit, totals.drop_late - earlier.drop_late,
             totals.drop_output_full - earlier.drop_output_full, shed_results);

    // within line rate again: nothing may be late or output-full
    sink_percent = 100;
    line_time    = real'(cyc + 40);
    line_rate_traffic(300, 60, 400, 0, 5, 0, 0, 1);
    wait_idle(800);
  endtask

  // ===========================================================================
  // Header stacks of the IPv6, tunnel, reach and malformed cases
  // ===========================================================================
  localparam int ETH_SKIP = 'h88B5;
  localparam int UDP_VXLAN = 4789;

  // A skip header of the testbench's graph may stand between the Ethernet
  // header and the IP header, so that the IP header can start at any even
  // byte.
  typedef struct {
    int tags;
    int skip;
    int version;
    int ihl;
    int ext;
    int proto;
    int payload;
    bit udp_zero;
    int hop;
  } stack_t;

  function automatic stack_t random_stack();
    stack_t stack;
    int     pick;
    stack.tags     = below(3);
    stack.skip     = 0;
    stack.version  = chance(50) ? 4 : 6;
    stack.ihl      = chance(70) ? 5 : range(6, 15);
    stack.ext      = chance(50) ? 0 : range(1, 2);
    pick           = below(100);
    stack.proto    = pick < 45 ? 6 : (pick < 90 ? 17 : (pick < 95 ? 58 : 59));
    stack.payload  = range(0, 200);
    stack.udp_zero = chance(10);
    stack.hop      = chance(15) ? below(2) : range(2, 255);
    return stack;
  endfunction

  function automatic bytes_t l4_bytes(int proto, int payload);
    bytes_t segment;
    case (proto)
      6: begin
        push16(segment, 16'(rnd()));
        push16(segment, 16'(rnd()));
        push32(segment, rnd());
        push32(segment, rnd());
        segment.push_back(8'h50);
        segment.push_back(8'h18);
        push16(segment, 16'(rnd()));
        push16(segment, 16'h0);
        push16(segment, 16'h0);
      end
      17: begin
        push16(segment, 16'(rnd()));
        push16(segment, 16'(rnd()));
        push16(segment, 16'h0);
        push16(segment, 16'h0);
      end
      58: begin
        segment.push_back(8'd128);
        segment.push_back(8'd0);
        push16(segment, 16'(rnd()));
        push32(segment, rnd());
      end
      default: begin
      end
    endcase
    for (int index = 0; index < payload; index++) begin
      segment.push_back(8'(rnd()));
    end
    if (proto == 17) begin
      put16(segment, 4, 16'(segment.size()));
    end
    return segment;
  endfunction

  // a frame of one header stack and the headers that the parser reports
  function automatic bytes_t stack_bytes(stack_t stack, output hdrs_t hdrs);
    bytes_t data;
    bytes_t segment;
    int     ip_at;
    int     l4_at;
    int     next;
    hdrs = '{default: 0};
    for (int index = 0; index < 12; index++) begin
      data.push_back(8'(rnd()));
    end
    for (int tag = 0; tag < stack.tags; tag++) begin
      push16(data, chance(50) ? 16'h8100 : 16'h88A8);
      push16(data, 16'(rnd()));
    end
    hdrs.tags = stack.tags;
    if (stack.skip > 0) begin
      push16(data, 16'(ETH_SKIP));
      for (int index = 0; index < stack.skip; index++) begin
        data.push_back(8'(rnd()));
      end
    end else begin
      push16(data, (stack.version == 4) ? 16'h0800 : 16'h86DD);
    end
    ip_at   = data.size();
    segment = l4_bytes(stack.proto, stack.payload);

    if (stack.version == 4) begin
      data.push_back(8'(8'h40 | stack.ihl));
      data.push_back(8'(rnd()));
      push16(data, 16'(4 * stack.ihl + segment.size()));
      push16(data, 16'(rnd()));
      push16(data, chance(50) ? 16'h4000 : 16'h0000);
      data.push_back(8'(stack.hop));
      data.push_back(8'(stack.proto));
      push16(data, 16'h0);
      push32(data, rnd());
      push32(data, rnd());
      while (data.size() < ip_at + 4 * stack.ihl) begin
        data.push_back(8'(rnd()));
      end
      put16(data, ip_at + 10, ip_checksum(data, ip_at, 4 * stack.ihl));
    end else begin
      int ext_bytes[$];
      int total;
      total = 0;
      for (int index = 0; index < stack.ext; index++) begin
        ext_bytes.push_back(8 * range(1, 3));
        total += ext_bytes[index];
      end
      push32(data, {4'h6, 8'(rnd()), 20'(rnd())});
      push16(data, 16'(total + segment.size()));
      data.push_back((stack.ext != 0) ? 8'd0 : 8'(stack.proto));
      data.push_back(8'(stack.hop));
      for (int index = 0; index < 32; index++) begin
        data.push_back(8'(rnd()));
      end
      for (int index = 0; index < stack.ext; index++) begin
        next = (index + 1 < stack.ext) ? (chance(50) ? 43 : 60) : stack.proto;
        data.push_back(8'(next));
        data.push_back(8'(ext_bytes[index] / 8 - 1));
        for (int fill = 2; fill < ext_bytes[index]; fill++) begin
          data.push_back(8'(rnd()));
        end
      end
    end
    l4_at = data.size();
    foreach (segment[index]) begin
      data.push_back(segment[index]);
    end
    if ((stack.proto == 6) || ((stack.proto == 17) && !stack.udp_zero)) begin
      put16(data, l4_at + ((stack.proto == 6) ? 16 : 6), segment_check(
            segment, data, ip_at, stack.version, stack.proto));
    end
    while (data.size() < 60) begin
      data.push_back(8'h00);
    end

    hdrs.ip_version = stack.version;
    hdrs.ip_at      = ip_at;
    hdrs.ip_end     = l4_at + segment.size();
    if ((stack.proto == 6) || (stack.proto == 17)) begin
      hdrs.l4_proto = stack.proto;
      hdrs.l4_at    = l4_at;
    end
    return data;
  endfunction

  function automatic void build_stack(Frame frame, stack_t stack);
    frame.data = stack_bytes(stack, frame.hdrs);
    fill_key(frame);
  endfunction

  // VXLAN over IPv4 or IPv6 around a frame of the given stack; the key and
  // the IP and L4 headers are those of the inner frame
  function automatic void build_tunnel(Frame frame, int outer_tags, int outer_version,
                                       stack_t inner);
    bytes_t data;
    bytes_t inner_data;
    hdrs_t  inner_hdrs;
    bytes_t udp;
    int     ip_at;
    int     outer;
    inner_data = stack_bytes(inner, inner_hdrs);
    push16(udp, 16'(rnd()));
    push16(udp, 16'(UDP_VXLAN));
    push16(udp, 16'(8 + 8 + inner_data.size()));
    push16(udp, 16'h0);
    push32(udp, 32'h0800_0000);
    push32(udp, {24'(rnd()), 8'h00});
    foreach (inner_data[index]) begin
      udp.push_back(inner_data[index]);
    end
    for (int index = 0; index < 12; index++) begin
      data.push_back(8'(rnd()));
    end
    for (int tag = 0; tag < outer_tags; tag++) begin
      push16(data, 16'h8100);
      push16(data, 16'(rnd()));
    end
    push16(data, (outer_version == 4) ? 16'h0800 : 16'h86DD);
    ip_at = data.size();
    if (outer_version == 4) begin
      push32(data, {8'h45, 8'(rnd()), 16'(20 + udp.size())});
      push32(data, {16'(rnd()), 16'h4000});
      push32(data, {8'(range(0, 255)), 8'd17, 16'h0});
      push32(data, rnd());
      push32(data, rnd());
      put16(data, ip_at + 10, ip_checksum(data, ip_at, 20));
    end else begin
      push32(data, {4'h6, 8'(rnd()), 20'(rnd())});
      push16(data, 16'(udp.size()));
      data.push_back(8'd17);
      data.push_back(8'(range(0, 255)));
      for (int index = 0; index < 32; index++) begin
        data.push_back(8'(rnd()));
      end
    end
    outer = data.size();
    foreach (udp[index]) begin
      data.push_back(udp[index]);
    end
    if (outer_version == 6) begin
      put16(data, outer + 6, segment_check(udp, data, ip_at, 6, 17));
    end
    frame.data = data;
    frame.hdrs = inner_hdrs;
    frame.hdrs.tags = outer_tags;
    frame.hdrs.tunnel = 1;
    frame.hdrs.ip_at += outer + 16;
    frame.hdrs.ip_end += outer + 16;
    if (inner_hdrs.l4_proto != 0) begin
      frame.hdrs.l4_at += outer + 16;
    end
    fill_key(frame);
  endfunction

  function automatic inv_action_t edit_action();
    inv_action_t action;
    action = random_action();
    action.kind = chance(80) ? ACT_FORWARD : ACT_TO_HOST;
    return action;
  endfunction

  function automatic inv_action_t clear_edits(inv_action_t action);
    action.vlan_op     = VLAN_KEEP;
    action.set_eth_src = 0;
    action.set_eth_dst = 0;
    action.set_ip_src  = 0;
    action.set_ip_dst  = 0;
    action.set_dscp    = 0;
    action.set_l4_src  = 0;
    action.set_l4_dst  = 0;
    action.dec_ttl     = 0;
    return action;
  endfunction

  // the one edit numbered pick: 0 to 5 are L2 edits, 6 to 11 IP and L4 edits
  function automatic inv_action_t one_edit(inv_action_t action, int pick);
    action = clear_edits(action);
    case (pick)
      0: action.set_eth_src = 1;
      1: action.set_eth_dst = 1;
      2: action.vlan_op = VLAN_SET;
      3: action.vlan_op = VLAN_PUSH;
      4: action.vlan_op = VLAN_POP;
      5: begin
        action.set_eth_src = 1;
        action.set_eth_dst = 1;
        action.vlan_op     = inv_vlan_op_e'(below(4));
      end
      6: action.set_ip_src = 1;
      7: action.set_ip_dst = 1;
      8: action.set_dscp = 1;
      9: action.set_l4_src = 1;
      10: action.set_l4_dst = 1;
      default: action.dec_ttl = 1;
    endcase
    return action;
  endfunction

  // new source port that makes the computed UDP checksum 0
  function automatic void zero_udp_sum(Frame frame);
    bytes_t    segment;
    bytes_t    edited;
    bit [31:0] sum;
    int        ip_at;
    ip_at   = frame.hdrs.ip_at;
    segment = l4_segment(frame);
    edited  = frame.data;
    if (frame.action.set_ip_src && (frame.hdrs.ip_version == 4)) begin
      put32(edited, ip_at + 12, frame.action.ip_src);
    end
    if (frame.action.set_ip_dst && (frame.hdrs.ip_version == 4)) begin
      put32(edited, ip_at + 16, frame.action.ip_dst);
    end
    if (frame.action.set_l4_dst) begin
      put16(segment, 2, frame.action.l4_dst);
    end
    put16(segment, 0, 16'h0);
    put16(segment, 6, 16'h0);
    if (frame.hdrs.ip_version == 6) begin
      sum = add_bytes(edited, ip_at + 8, 32, 0);
    end else begin
      sum = add_bytes(edited, ip_at + 12, 8, 0);
    end
    sum += 32'd17 + 32'(segment.size());
    frame.action.set_l4_src = 1;
    frame.action.l4_src = ~fold(add_bytes(segment, 0, segment.size(), sum));
  endfunction

  function automatic void intend(Frame frame, bit deliver, inv_exc_reason_e reason = EXC_MISS);
    frame.intent         = 1;
    frame.intent_deliver = deliver;
    frame.intent_reason  = reason;
  endfunction

  // Directed frames must come out as built, so that a case cannot pass
  // untested through another branch of the model.
  function automatic void check_intents();
    int directed;
    directed = 0;
    foreach (frames[index]) begin
      Frame frame;
      frame = frames[index];
      if (!frame.intent) begin
        continue;
      end
      directed++;
      check(frame.classified, {"directed frame not classified: ", describe(frame)});
      if (frame.intent_deliver) begin
        check(frame.forward, {"directed frame not delivered: ", describe(frame)});
      end else begin
        check(frame.record && !frame.forward && (frame.reason == frame.intent_reason), $sformatf(
              "directed frame without its %0s record: %s", frame.intent_reason.name(),
              describe(frame)));
      end
      if (frame.intent_sum_ones) begin
        check(frame.forward && (get16(frame.expect_out, frame.hdrs.l4_at + 6) == 'hFFFF), {
              "UDP sum of zero not sent as all ones: ", describe(frame)});
      end
    end
    $display("directed frames with a planned outcome: %0d", directed);
  endfunction

  function automatic Frame hit_frame();
    Frame frame;
    frame         = new();
    frame.hit     = 1;
    frame.rule_id = RULE_ID_W'(rnd());
    frame.action  = edit_action();
    return frame;
  endfunction

  // IPv6 with extension headers: DSCP, hop limit, TCP and UDP ports with
  // their checksums, UDP sums of zero, received zero sums, and the IPv4
  // address edits that do not apply
  task automatic test_ipv6();
    Frame frame;
    int   t0;
    t0 = cyc + 40;
    for (int index = 0; index < 600; index++) begin
      stack_t stack;
      int     kind;
      kind          = below(8);
      stack         = random_stack();
      stack.version = 6;
      frame         = hit_frame();
      case (kind)
        0: begin
          stack.proto    = 17;
          stack.udp_zero = 0;
        end
        1: begin
          stack.proto    = 17;
          stack.udp_zero = 1;
        end
        2: stack.hop = below(2);
        default: begin
        end
      endcase
      build_stack(frame, stack);
      if (kind == 3) begin
        frame.action = clear_edits(frame.action);
        frame.action.set_ip_src = chance(70);
        frame.action.set_ip_dst = !frame.action.set_ip_src || chance(50);
      end
      if (kind <= 2) begin
        frame.action.dec_ttl = chance(70);
        frame.action.set_dscp = chance(70);
      end
      if (kind == 0) begin
        frame.action.kind = ACT_FORWARD;
        frame.action.vlan_op = chance(50) ? VLAN_KEEP : VLAN_SET;
        zero_udp_sum(frame);
        if (frame.action.dec_ttl && (stack.hop <= 1)) begin
          intend(frame, 0, EXC_TTL);
        end else begin
          intend(frame, 1);
          frame.intent_sum_ones = 1;
        end
      end
      if ((kind == 1) && chance(50)) begin
        frame.action.set_l4_src = 1;
      end
      if (kind == 2) begin
        frame.action.dec_ttl = 1;
        intend(frame, 0, EXC_TTL);
      end
      if (kind == 3) begin
        intend(frame, 1);
      end
      place(frame, t0, 0, RES_ON_TIME, 16, DEADLINE);
      t0 = line_rate_next(frame);
    end
    wait_idle(500);
  endtask

  // VXLAN frames: every L2 edit on the outer header, every IP and L4 edit to
  // the host
  task automatic test_tunnel();
    Frame frame;
    int   t0;
    t0 = cyc + 40;
    for (int index = 0; index < 480; index++) begin
      stack_t stack;
      stack         = random_stack();
      stack.tags    = below(2);
      stack.payload = range(0, 120);
      frame         = hit_frame();
      build_tunnel(frame, below(3), chance(50) ? 4 : 6, stack);
      if (index < 240) begin
        frame.action = one_edit(frame.action, index % 12);
        intend(frame, index % 12 < 6, EXC_TUNNEL_EDIT);
      end
      place(frame, t0, 0, RES_ON_TIME, 16, DEADLINE);
      t0 = line_rate_next(frame);
    end
    wait_idle(500);
  endtask

  // IP headers at every even offset: fields and checksums in the first,
  // second and, after a push, third beat, and edits past byte 127
  task automatic test_reach();
    Frame frame;
    int   t0;
    t0 = cyc + 40;
    // named cases: TCP at 112 and UDP at 122 reach past byte 127, TCP at 110
    // and UDP at 120 do not
    for (int index = 0; index < 8; index++) begin
      stack_t stack;
      stack         = random_stack();
      stack.tags    = 0;
      stack.version = 4;
      stack.ihl     = 5;
      stack.proto   = (index % 4 < 2) ? 6 : 17;
      stack.hop     = 64;
      stack.payload = 40;
      stack.udp_zero = 0;
      case (index % 4)
        0: stack.skip = 112 - 20 - 14;
        1: stack.skip = 110 - 20 - 14;
        2: stack.skip = 122 - 20 - 14;
        default: stack.skip = 120 - 20 - 14;
      endcase
      frame = hit_frame();
      build_stack(frame, stack);
      frame.action = clear_edits(frame.action);
      if (index < 4) begin
        frame.action.set_l4_dst = 1;
      end else begin
        frame.action.set_l4_src = 1;
        frame.action.vlan_op    = VLAN_PUSH;
      end
      check((frame.hdrs.l4_at == 112) == (index % 4 == 0), "TCP at byte 112 placed");
      intend(frame, (index % 2) == 1, EXC_REACH);
      place(frame, t0, 0, RES_ON_TIME, 16, DEADLINE);
      t0 = line_rate_next(frame);
    end
    for (int index = 0; index < 800; index++) begin
      stack_t stack;
      int     ip_at;
      stack         = random_stack();
      stack.ext     = 0;
      ip_at         = 2 * range(8 + 2 * stack.tags, 63);
      stack.skip    = ip_at - 14 - 4 * stack.tags;
      stack.payload = range(0, 80);
      frame         = hit_frame();
      build_stack(frame, stack);
      place(frame, t0, 0, RES_ON_TIME, 16, DEADLINE);
      t0 = line_rate_next(frame);
    end
    wait_idle(500);
  endtask

  // header_malformed in the key with IP and L4 headers in the summary: MAC
  // and VLAN edits only, no TTL drop
  task automatic test_malformed();
    Frame frame;
    int   t0;
    t0 = cyc + 40;
    for (int index = 0; index < 400; index++) begin
      stack_t stack;
      stack = random_stack();
      if (chance(30)) begin
        stack.hop = below(2);
      end
      frame = hit_frame();
      frame.data = stack_bytes(stack, frame.hdrs);
      frame.hdrs.malformed = chance(80);
      fill_key(frame);
      frame.action.dec_ttl = chance(50);
      if (frame.hdrs.malformed) begin
        intend(frame, 1);
      end
      place(frame, t0, 0, RES_ON_TIME, 16, DEADLINE);
      t0 = line_rate_next(frame);
    end
    wait_idle(500);
  endtask

  task automatic test_random();
    sink_percent     = 35;
    fop_full_percent = 10;
    line_rate_traffic(800, 60, 3000, 5, 5, 1, 1, 0);
    wait_idle(2000);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  `include "tb_dispatch.svh"

  `TB_TEST(line_rate)
  `TB_TEST(paced)
  `TB_TEST(ct_window)
  `TB_TEST(store_forward)
  `TB_TEST(late)
  `TB_TEST(output_full)
  `TB_TEST(jumbo)
  `TB_TEST(miss_policy)
  `TB_TEST(action_ttl)
  `TB_TEST(push_burst)
  `TB_TEST(fop_full)
  `TB_TEST(fop_overload)
  `TB_TEST(checksum)
  `TB_TEST(scapy)
  `TB_TEST(reset_mid)
  `TB_TEST(random)
  `TB_TEST(ipv6)
  `TB_TEST(tunnel)
  `TB_TEST(reach)
  `TB_TEST(malformed)

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    // +case names the scenario when one scenario runs under several test names
    if (!$value$plusargs("case=%s", test_name) && !$value$plusargs("test=%s", test_name)) begin
      test_name = "line_rate";
    end
    seed_from_plusargs();
    checks            = 0;
    errors            = 0;
    cyc               = 0;
    rst_n             = 1'b0;
    sink_percent      = 100;
    stall_from        = 0;
    stall_to          = 0;
    fop_full_percent  = 0;
    fop_window_period = 0;
    fop_window_length = 0;
    lane_model        = 0;
    pace_beats        = 0;
    shed_results      = 0;
    owed_from         = 0;
    owed_high_cycles  = 0;
    owed_low_cycles   = 0;
    owed_late_frames  = 0;
    lane_full_cycles  = 0;
    cfg_miss_to_queue = 1'b1;
    cfg_miss_queue    = 8'h5A;
    last_res_cycle    = 0;
    last_beat_cycle   = 0;
    last_activity     = 0;
    next_id           = 0;
    line_time         = 0.0;
    totals            = '{default: 0};
    dump              = 0;
    tx_open           = 0;
    record_open       = 0;
    record_more       = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    `TB_RUN_TEST
    if (!test_found) $fatal(1, "unknown test %s", test_name);
    if (test_name != "miss_policy") begin
      score();
      check_intents();
    end
    if (test_name == "fop_overload") begin
      check((owed_high_cycles > 0) && (owed_low_cycles > 0) && (owed_late_frames > 0), $sformatf(
            "discard ops owed reached %0d in %0d cycles and stayed below in %0d", SHED_OWED,
            owed_high_cycles, owed_low_cycles));
    end
    if (dump != 0) begin
      $fclose(dump);
    end

    if (latencies.size() != 0) begin
      int low;
      int high;
      low  = latencies[0];
      high = latencies[0];
      foreach (latencies[index]) begin
        low  = (latencies[index] < low) ? latencies[index] : low;
        high = (latencies[index] > high) ? latencies[index] : high;
      end
      check(low == high, $sformatf("latency varies from %0d to %0d cycles", low, high));
      check(high <= MAX_LATENCY, $sformatf("latency %0d cycles above %0d", high, MAX_LATENCY));
      $display("latency first rx beat to first tx beat: %0d cycles over %0d cut-through frames",
               high, latencies.size());
    end
    if ((test_name == "line_rate") || (test_name == "paced")) begin
      check(latencies.size() > 100, "too few latency samples");
    end
    if (test_name == "ct_window") begin
      check((latencies.size() == 30) && (held_latencies.size() == 30), $sformatf(
            "%0d cut-through and %0d held frames measured", latencies.size(), held_latencies.size()));
      foreach (held_latencies[index]) begin
        check((latencies.size() != 0) && (held_latencies[index] > latencies[0]), $sformatf(
              "frame with its last beat %0d cycles after the first left after %0d cycles",
              CT_WINDOW + 1, held_latencies[index]));
      end
    end

    report_verdict(checks, errors);
  end

endmodule
