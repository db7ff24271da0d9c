// =============================================================================
// tb_fce_nic_parse.svh : programmable parser and tunnel edit tests
// =============================================================================

// =============================================================================
// Header lists
// =============================================================================
// A frame is built from a list of headers. The list also gives the key of
// the frame, worked out from the key rules of the specification on the
// header values rather than on the bytes.
typedef enum int {
  PH_L2,
  PH_IPV4,
  PH_IPV6,
  PH_HBH,
  PH_ROUTING,
  PH_DEST,
  PH_FRAG,
  PH_AH,
  PH_TCP,
  PH_UDP,
  PH_ICMP,
  PH_ICMP6,
  PH_VXLAN
} phdr_e;

typedef struct {
  phdr_e        kind;
  logic [47:0]  eth_dst;
  logic [47:0]  eth_src;
  int           tags;
  logic [15:0]  tpid0;
  logic [15:0]  tci0;
  logic [15:0]  tpid1;
  logic [15:0]  tci1;
  logic [15:0]  ether_type;     // when no IP header follows
  logic [127:0] ip_src;         // IPv4 in bits 31:0
  logic [127:0] ip_dst;
  logic [7:0]   tos;            // TOS or traffic class
  logic [7:0]   ttl;            // TTL or hop limit
  logic [19:0]  label;
  bit           more_fragments;
  logic [12:0]  frag_offset;
  int           ip_options;
  logic [7:0]   first_byte;     // byte 0 of an IP header when not 0
  bit           forced_next;    // next header or protocol as given
  logic [7:0]   next_header;
  int           ext_bytes;
  logic [15:0]  l4_src;         // ICMP type in bits 7:0
  logic [15:0]  l4_dst;         // ICMP code in bits 7:0
  bit           udp_zero_check;
  logic [23:0]  vni;
  logic [7:0]   vxlan_flags;
} phdr_t;

typedef phdr_t phdr_q_t[$];

// a parse case of scapy
typedef struct {
  string       name;
  bit          ipv6_graph;
  int unsigned port;
  byte_q_t     data;
  inv_key_t    key;
} parse_case_t;

localparam logic [15:0] VXLAN_PORT = 16'd4789;
localparam logic [15:0] ETYPE_ARP = 16'h0806;
localparam int unsigned GRAPH_COMMIT_BOUND = 12;

function automatic phdr_t blank_hdr(input phdr_e kind);
  /* verilator no_inline_task */
  phdr_t hdr;
  hdr = '{kind: kind, default: '0};
  hdr.ttl = 8'd64;
  hdr.tpid0 = 16'h8100;
  hdr.tpid1 = 16'h8100;
  hdr.ether_type = ETYPE_ARP;
  hdr.vxlan_flags = 8'h08;
  return hdr;
endfunction

function automatic phdr_t l2_hdr(input logic [47:0] dst, input logic [47:0] src, input int tags,
                                 input logic [15:0] tci0 = 16'h0, input logic [15:0] tci1 = 16'h0);
  /* verilator no_inline_task */
  phdr_t hdr;
  hdr = blank_hdr(PH_L2);
  hdr.eth_dst = dst;
  hdr.eth_src = src;
  hdr.tags = tags;
  hdr.tci0 = tci0;
  hdr.tci1 = tci1;
  return hdr;
endfunction

function automatic phdr_t ip4_hdr(input logic [31:0] src, input logic [31:0] dst,
                                  input logic [7:0] tos = 8'h0);
  /* verilator no_inline_task */
  phdr_t hdr;
  hdr = blank_hdr(PH_IPV4);
  hdr.ip_src = 128'(src);
  hdr.ip_dst = 128'(dst);
  hdr.tos = tos;
  return hdr;
endfunction

function automatic phdr_t ip6_hdr(input logic [127:0] src, input logic [127:0] dst,
                                  input logic [7:0] tclass = 8'h0, input logic [19:0] label = '0);
  /* verilator no_inline_task */
  phdr_t hdr;
  hdr = blank_hdr(PH_IPV6);
  hdr.ip_src = src;
  hdr.ip_dst = dst;
  hdr.tos = tclass;
  hdr.label = label;
  return hdr;
endfunction

function automatic phdr_t ext_hdr(input phdr_e kind, input int bytes);
  /* verilator no_inline_task */
  phdr_t hdr;
  hdr = blank_hdr(kind);
  hdr.ext_bytes = bytes;
  return hdr;
endfunction

function automatic phdr_t frag_hdr(input logic [12:0] offset, input bit more);
  /* verilator no_inline_task */
  phdr_t hdr;
  hdr = blank_hdr(PH_FRAG);
  hdr.frag_offset = offset;
  hdr.more_fragments = more;
  return hdr;
endfunction

function automatic phdr_t l4_hdr(input phdr_e kind, input logic [15:0] src, input logic [15:0] dst);
  /* verilator no_inline_task */
  phdr_t hdr;
  hdr = blank_hdr(kind);
  hdr.l4_src = src;
  hdr.l4_dst = dst;
  return hdr;
endfunction

function automatic phdr_t vxlan_hdr(input logic [23:0] vni);
  /* verilator no_inline_task */
  phdr_t hdr;
  hdr = blank_hdr(PH_VXLAN);
  hdr.vni = vni;
  return hdr;
endfunction

// IPv4 protocol or IPv6 next header that announces a header kind
function automatic logic [7:0] proto_of(input phdr_e kind, input bit over_v6);
  /* verilator no_inline_task */
  case (kind)
    PH_HBH: return 8'd0;
    PH_ROUTING: return 8'd43;
    PH_DEST: return 8'd60;
    PH_FRAG: return 8'd44;
    PH_AH: return 8'd51;
    PH_TCP: return 8'd6;
    PH_UDP: return 8'd17;
    PH_ICMP: return 8'd1;
    PH_ICMP6: return 8'd58;
    PH_IPV4: return 8'd4;
    PH_IPV6: return 8'd41;
    default: return 8'd59;
  endcase
endfunction

function automatic logic [7:0] next_of(input phdr_q_t list, input int index);
  /* verilator no_inline_task */
  if (list[index].forced_next) return list[index].next_header;
  if (index + 1 >= list.size()) return 8'd59;
  return proto_of(list[index+1].kind, 1'b1);
endfunction

function automatic int hdr_bytes(input phdr_t hdr);
  /* verilator no_inline_task */
  case (hdr.kind)
    PH_L2: return 14 + 4 * hdr.tags;
    PH_IPV4: return 20 + hdr.ip_options;
    PH_IPV6: return 40;
    PH_HBH, PH_ROUTING, PH_DEST, PH_AH: return hdr.ext_bytes;
    PH_FRAG, PH_UDP, PH_VXLAN: return 8;
    PH_TCP: return 20;
    default: return 4;
  endcase
endfunction

// ones' complement sum of bytes, odd byte padded with zero
function automatic logic [31:0] fold_in(input byte_q_t data, input int first, input int count,
                                        input logic [31:0] sum);
  /* verilator no_inline_task */
  logic [31:0] acc;
  acc = sum;
  for (int idx = 0; idx < count; idx += 2) begin
    logic [15:0] word;
    word = {data[first+idx], (idx + 1 < count) ? data[first+idx+1] : 8'h00};
    acc  = acc + 32'(word);
    acc  = {16'h0, acc[15:0]} + {16'h0, acc[31:16]};
  end
  return acc;
endfunction

function automatic logic [15:0] finish_sum(input logic [31:0] sum);
  /* verilator no_inline_task */
  logic [31:0] acc;
  acc = {16'h0, sum[15:0]} + {16'h0, sum[31:16]};
  acc = {16'h0, acc[15:0]} + {16'h0, acc[31:16]};
  return ~acc[15:0];
endfunction

// TCP or UDP checksum from scratch over the pseudo-header of the IP header at
// ip and the segment from l4 to the end of the frame
function automatic logic [15:0] segment_checksum(input byte_q_t data, input int ip, input bit v6,
                                                 input int l4, input int check_at,
                                                 input logic [7:0] proto);
  /* verilator no_inline_task */
  byte_q_t copy;
  logic [31:0] sum;
  int length;
  copy = data;
  copy[check_at] = 8'h00;
  copy[check_at+1] = 8'h00;
  length = data.size() - l4;
  sum = '0;
  if (v6) begin
    sum = fold_in(copy, ip + 8, 32, sum);
  end else begin
    sum = fold_in(copy, ip + 12, 8, sum);
  end
  sum = sum + 32'(length[15:0]) + 32'(length[31:16]) + 32'(proto);
  sum = fold_in(copy, l4, length, sum);
  return finish_sum(sum);
endfunction

function automatic void put_word(ref byte_q_t data, input int at, input logic [15:0] value);
  data[at]   = value[15:8];
  data[at+1] = value[7:0];
endfunction

// Frame of a header list, padded with a pattern to length bytes or cut to
// length bytes when the headers are longer. Lengths and checksums are
// those of the whole frame before any cut.
function automatic byte_q_t build_hdrs(input phdr_q_t list, input int length,
                                       ref int offsets[$]);
  /* verilator no_inline_task */
  byte_q_t data;
  int total;
  offsets.delete();
  foreach (list[idx]) begin
    phdr_t hdr;
    logic [7:0] next;
    hdr = list[idx];
    next = next_of(list, idx);
    offsets.push_back(data.size());
    case (hdr.kind)
      PH_L2: begin
        logic [15:0] type_word;
        for (int at = 5; at >= 0; at--) data.push_back(hdr.eth_dst[8*at+:8]);
        for (int at = 5; at >= 0; at--) data.push_back(hdr.eth_src[8*at+:8]);
        if (hdr.tags >= 1) begin
          data.push_back(hdr.tpid0[15:8]);
          data.push_back(hdr.tpid0[7:0]);
          data.push_back(hdr.tci0[15:8]);
          data.push_back(hdr.tci0[7:0]);
        end
        if (hdr.tags >= 2) begin
          data.push_back(hdr.tpid1[15:8]);
          data.push_back(hdr.tpid1[7:0]);
          data.push_back(hdr.tci1[15:8]);
          data.push_back(hdr.tci1[7:0]);
        end
        type_word = hdr.ether_type;
        if (idx + 1 < list.size() && list[idx+1].kind == PH_IPV4) type_word = ETYPE_IPV4;
        if (idx + 1 < list.size() && list[idx+1].kind == PH_IPV6) type_word = ETYPE_IPV6;
        data.push_back(type_word[15:8]);
        data.push_back(type_word[7:0]);
      end
      PH_IPV4: begin
        data.push_back((hdr.first_byte != 0) ? hdr.first_byte : {4'd4, 4'(5 + hdr.ip_options / 4)});
        data.push_back(hdr.tos);
        data.push_back(8'h00);
        data.push_back(8'h00);
        data.push_back(8'h12);
        data.push_back(8'h34);
        data.push_back({2'b00, hdr.more_fragments, hdr.frag_offset[12:8]});
        data.push_back(hdr.frag_offset[7:0]);
        data.push_back(hdr.ttl);
        data.push_back(hdr.forced_next ? hdr.next_header :
                       (idx + 1 < list.size()) ? proto_of(list[idx+1].kind, 1'b0) : 8'd59);
        data.push_back(8'h00);
        data.push_back(8'h00);
        for (int at = 3; at >= 0; at--) data.push_back(hdr.ip_src[8*at+:8]);
        for (int at = 3; at >= 0; at--) data.push_back(hdr.ip_dst[8*at+:8]);
        for (int at = 0; at < hdr.ip_options; at++) data.push_back(8'h01);
      end
      PH_IPV6: begin
        data.push_back((hdr.first_byte != 0) ? hdr.first_byte : {4'd6, hdr.tos[7:4]});
        data.push_back({hdr.tos[3:0], hdr.label[19:16]});
        data.push_back(hdr.label[15:8]);
        data.push_back(hdr.label[7:0]);
        data.push_back(8'h00);
        data.push_back(8'h00);
        data.push_back(next);
        data.push_back(hdr.ttl);
        for (int at = 15; at >= 0; at--) data.push_back(hdr.ip_src[8*at+:8]);
        for (int at = 15; at >= 0; at--) data.push_back(hdr.ip_dst[8*at+:8]);
      end
      PH_HBH, PH_ROUTING, PH_DEST: begin
        data.push_back(next);
        data.push_back(8'(hdr.ext_bytes / 8 - 1));
        for (int at = 2; at < hdr.ext_bytes; at++) data.push_back(8'h00);
      end
      PH_AH: begin
        data.push_back(next);
        data.push_back(8'(hdr.ext_bytes / 4 - 2));
        for (int at = 2; at < hdr.ext_bytes; at++) data.push_back(8'(at));
      end
      PH_FRAG: begin
        data.push_back(next);
        data.push_back(8'h00);
        data.push_back(hdr.frag_offset[12:5]);
        data.push_back({hdr.frag_offset[4:0], 2'b00, hdr.more_fragments});
        data.push_back(8'hA5);
        data.push_back(8'h5A);
        data.push_back(8'h00);
        data.push_back(8'h01);
      end
      PH_TCP: begin
        data.push_back(hdr.l4_src[15:8]);
        data.push_back(hdr.l4_src[7:0]);
        data.push_back(hdr.l4_dst[15:8]);
        data.push_back(hdr.l4_dst[7:0]);
        for (int at = 4; at < 12; at++) data.push_back(8'(at * 17));
        data.push_back(8'h50);
        data.push_back(8'h10);
        data.push_back(8'h20);
        data.push_back(8'h00);
        for (int at = 16; at < 20; at++) data.push_back(8'h00);
      end
      PH_UDP: begin
        data.push_back(hdr.l4_src[15:8]);
        data.push_back(hdr.l4_src[7:0]);
        data.push_back(hdr.l4_dst[15:8]);
        data.push_back(hdr.l4_dst[7:0]);
        for (int at = 4; at < 8; at++) data.push_back(8'h00);
      end
      PH_ICMP, PH_ICMP6: begin
        data.push_back(hdr.l4_src[7:0]);
        data.push_back(hdr.l4_dst[7:0]);
        data.push_back(8'h00);
        data.push_back(8'h00);
      end
      PH_VXLAN: begin
        data.push_back(hdr.vxlan_flags);
        data.push_back(8'h00);
        data.push_back(8'h00);
        data.push_back(8'h00);
        data.push_back(hdr.vni[23:16]);
        data.push_back(hdr.vni[15:8]);
        data.push_back(hdr.vni[7:0]);
        data.push_back(8'h00);
      end
      default: ;
    endcase
  end

  // payload
  begin
    bit [31:0] state;
    state = 32'hC0DE_0000 + 32'(length);
    while (data.size() < length) data.push_back(8'(next_random(state)));
  end
  total = data.size();

  // lengths, then checksums from the innermost header out
  foreach (list[idx]) begin
    int at;
    at = offsets[idx];
    if (list[idx].kind == PH_IPV4) put_word(data, at + 2, 16'(total - at));
    if (list[idx].kind == PH_IPV6) put_word(data, at + 4, 16'(total - at - 40));
    if (list[idx].kind == PH_UDP) put_word(data, at + 4, 16'(total - at));
  end
  for (int idx = list.size() - 1; idx >= 0; idx--) begin
    int at;
    int ip;
    bit v6;
    at = offsets[idx];
    ip = -1;
    v6 = 1'b0;
    for (int back = idx - 1; back >= 0 && ip < 0; back--) begin
      if (list[back].kind == PH_IPV4 || list[back].kind == PH_IPV6) begin
        ip = offsets[back];
        v6 = (list[back].kind == PH_IPV6);
      end
    end
    if (list[idx].kind == PH_TCP && ip >= 0) begin
      put_word(data, at + 16, segment_checksum(data, ip, v6, at, at + 16, 8'd6));
    end
    if (list[idx].kind == PH_UDP && ip >= 0 && !(list[idx].udp_zero_check && !v6)) begin
      logic [15:0] check;
      check = segment_checksum(data, ip, v6, at, at + 6, 8'd17);
      put_word(data, at + 6, (check == 16'h0) ? 16'hFFFF : check);
    end
    if (list[idx].kind == PH_IPV4) begin
      byte_q_t copy;
      copy = data;
      copy[at+10] = 8'h00;
      copy[at+11] = 8'h00;
      put_word(data, at + 10, finish_sum(fold_in(copy, at, hdr_bytes(list[idx]), '0)));
    end
  end
  while (data.size() > length) data.pop_back();
  return data;
endfunction

// Key of a frame whose parse records the first recorded headers of its list
// and then ends, with the flags given.
function automatic inv_key_t key_of_hdrs(input phdr_q_t list, input int recorded,
                                         input int unsigned port, input inv_key_flags_t flags);
  /* verilator no_inline_task */
  inv_key_t key;
  int start;
  int tunnel;
  int l2;
  int ip;
  int l4;
  int proto_from;
  int frag;
  key = '0;
  key.in_port = 16'(port);
  tunnel = -1;
  for (int idx = 0; idx < recorded; idx++) if (list[idx].kind == PH_VXLAN) tunnel = idx;
  start = tunnel + 1;
  l2 = -1;
  ip = -1;
  l4 = -1;
  for (int idx = start; idx < recorded; idx++) begin
    case (list[idx].kind)
      PH_L2: l2 = idx;
      PH_IPV4, PH_IPV6: ip = idx;
      PH_TCP, PH_UDP, PH_ICMP, PH_ICMP6: l4 = idx;
      default: ;
    endcase
  end

  // Ethernet
  if (l2 >= 0) begin
    phdr_t hdr;
    hdr = list[l2];
    key.eth_dst = hdr.eth_dst;
    key.eth_src = hdr.eth_src;
    key.eth_type = hdr.ether_type;
    if (l2 + 1 < list.size() && list[l2+1].kind == PH_IPV4) key.eth_type = ETYPE_IPV4;
    if (l2 + 1 < list.size() && list[l2+1].kind == PH_IPV6) key.eth_type = ETYPE_IPV6;
    if (hdr.tags > 0) begin
      key.flags.vlan_tagged = 1'b1;
      key.vlan_pcp = hdr.tci0[15:13];
      key.vlan_id = hdr.tci0[11:0];
    end
  end

  // IP
  if (ip >= 0) begin
    phdr_t hdr;
    hdr = list[ip];
    if (hdr.kind == PH_IPV4) begin
      key.ip_src = {IPV4_MAPPED_PREFIX, hdr.ip_src[31:0]};
      key.ip_dst = {IPV4_MAPPED_PREFIX, hdr.ip_dst[31:0]};
      key.ip_tos = hdr.tos[7:2];
      key.ip_proto = hdr.forced_next ? hdr.next_header :
          (ip + 1 < list.size()) ? proto_of(list[ip+1].kind, 1'b0) : 8'd59;
      key.flags.ip_fragment = hdr.more_fragments || hdr.frag_offset != 0;
    end else begin
      key.ip_src = hdr.ip_src;
      key.ip_dst = hdr.ip_dst;
      key.ip_tos = hdr.tos[7:2];
      key.ip_label = hdr.label;
      proto_from = ip;
      frag = -1;
      for (int idx = ip + 1; idx < recorded; idx++) begin
        if (list[idx].kind inside {PH_HBH, PH_ROUTING, PH_DEST, PH_AH, PH_FRAG}) proto_from = idx;
        if (list[idx].kind == PH_FRAG) frag = idx;
      end
      key.ip_proto = next_of(list, proto_from);
      if (frag >= 0) begin
        key.flags.ip_fragment = list[frag].more_fragments || list[frag].frag_offset != 0;
      end
    end
  end

  // L4
  if (ip >= 0 && l4 >= 0) begin
    if (list[l4].kind inside {PH_TCP, PH_UDP}) begin
      key.l4_src = list[l4].l4_src;
      key.l4_dst = list[l4].l4_dst;
    end else begin
      key.l4_src = {8'h00, list[l4].l4_src[7:0]};
      key.l4_dst = {8'h00, list[l4].l4_dst[7:0]};
    end
  end

  // tunnel
  if (tunnel >= 0) begin
    key.tun_vni = list[tunnel].vni;
    key.flags.tunnel = 1'b1;
  end
  key.flags.user = flags.user;
  key.flags.parse_incomplete = flags.parse_incomplete;
  key.flags.header_malformed = flags.header_malformed;
  return key;
endfunction

function automatic inv_key_flags_t no_flags();
  /* verilator no_inline_task */
  return '0;
endfunction

function automatic inv_key_flags_t malformed_flag();
  /* verilator no_inline_task */
  inv_key_flags_t flags;
  flags = '0;
  flags.header_malformed = 1'b1;
  return flags;
endfunction

function automatic inv_key_flags_t incomplete_flag();
  /* verilator no_inline_task */
  inv_key_flags_t flags;
  flags = '0;
  flags.parse_incomplete = 1'b1;
  return flags;
endfunction

// =============================================================================
// Frames of header lists
// =============================================================================
// The scoreboard takes every key from the model. The key worked out from
// the header list must agree with it before the frame is sent.
inv_graph graph_now;

task automatic send_parsed(input int unsigned port, input phdr_q_t list, input int length,
                           input int recorded, input inv_key_flags_t flags,
                           output inv_frame frame);
  byte_q_t data;
  int offsets[$];
  inv_key_t want;
  inv_key_t model_key;
  data = build_hdrs(list, length, offsets);
  frame = raw_frame(port, data);
  want = key_of_hdrs(list, recorded, port, flags);
  model_key = parse_frame_graph(data, port, graph_now).key;
  check(model_key == want, $sformatf("frame %0d port %0d: model key %h, header list key %h",
                                     frame.id, port, model_key, want));
  send_frame(frame);
endtask

// =============================================================================
// Graph programming
// =============================================================================
// The driver sequence of the specification: wait for no pending commit,
// write the registers that differ, commit, wait for done and clear it.
longint graph_commit_cycle = -1;

task automatic graph_idle();
  logic [31:0] status;
  int unsigned polls;
  polls = 0;
  do begin
    u_host.reg_read(REG_GRAPH_STATUS, status);
    polls++;
  end while (status[GRAPH_PENDING] && polls < 64);
  check(!status[GRAPH_PENDING], "GRAPH_STATUS.pending stays set");
endtask

task automatic program_graph(input inv_graph want);
  inv_reg_writes_t list;
  logic [1:0] resp;
  logic [31:0] status;
  longint accepted;
  longint done;
  int unsigned polls;
  if (graph_now == null) graph_now = reset_graph();
  graph_idle();
  list = graph_change_writes(graph_now, want);
  foreach (list[idx]) begin
    u_host.u_master.write_resp(list[idx].offset, list[idx].value, resp);
    check(resp == 2'b00, $sformatf("graph write %h to %h: response %0d", list[idx].value,
                                   list[idx].offset, resp));
  end

  // commit
  u_host.u_master.write_timed(REG_GRAPH_CTRL, 32'h1 << GRAPH_COMMIT, resp, accepted, done);
  check(resp == 2'b00, $sformatf("GRAPH_CTRL commit: response %0d", resp));
  graph_commit_cycle = done;
  graph_list.push_back(graph_copy(want));
  graph_from.push_back(done);
  polls = 0;
  do begin
    u_host.reg_read(REG_GRAPH_STATUS, status);
    polls++;
  end while (!status[GRAPH_DONE] && polls < 64);
  check(status[GRAPH_DONE] && !status[GRAPH_PENDING], $sformatf(
        "GRAPH_STATUS %h after the commit, done expected", status));
  check(cycle - done <= GRAPH_COMMIT_BOUND + POLL_SLACK, $sformatf(
        "commit done %0d cycles after its response", cycle - done));
  u_host.reg_write(REG_GRAPH_STATUS, 32'h1 << GRAPH_DONE);
  u_host.reg_read(REG_GRAPH_STATUS, status);
  check(status[GRAPH_DONE] == 1'b0 && status[GRAPH_PENDING] == 1'b0, $sformatf(
        "GRAPH_STATUS %h after done was cleared", status));
  note($sformatf("graph committed with %0d register writes, response at %0d", list.size(), done));
  graph_now = graph_copy(want);
endtask

task automatic start_v6();
  start_up();
  graph_now = reset_graph();
  setup_profiles();
  program_graph(ipv6_vxlan_graph());
endtask

// =============================================================================
// Flows of IPv6 and VXLAN frames
// =============================================================================
typedef struct {
  phdr_q_t     list;
  int unsigned lengths[$];
  int          unit;  // bank, -1 ternary, -2 not installed yet
  int unsigned rule_id;
  inv_cmd_rec  rec;
} pflow_t;

pflow_t pflows[$];

function automatic logic [127:0] v6_addr(input logic [15:0] top);
  return {top, 16'h0DB8, 32'(rng.next()), 32'(rng.next()), 32'(rng.next())};
endfunction

function automatic phdr_t random_l2(input int max_tags);
  int tags;
  tags = int'(rng.below(max_tags + 1));
  return l2_hdr({8'h02, 40'(rng.next())}, {8'h02, 40'(rng.next())}, tags,
                {3'(rng.next()), 1'b0, 12'(rng.range(1, 4000))}, 16'(rng.next()));
endfunction

// kinds 0 to 4: IPv6 UDP, IPv6 ICMPv6, VXLAN over IPv4 with an inner
// Ethernet header only, VXLAN over IPv4 with inner IPv4 UDP, VXLAN over
// IPv6 with inner IPv6 TCP
function automatic pflow_t random_pflow(input int kind);
  pflow_t flow;
  phdr_t outer_udp;
  flow.unit = -2;
  flow.rule_id = 0;
  flow.rec = null;
  outer_udp = l4_hdr(PH_UDP, 16'(rng.range(49152, 65535)), VXLAN_PORT);
  outer_udp.udp_zero_check = rng.chance(50);
  case (kind)
    0: begin
      flow.list.push_back(l2_hdr({8'h02, 40'(rng.next())}, {8'h02, 40'(rng.next())}, 0));
      flow.list.push_back(ip6_hdr(v6_addr(16'h2001), v6_addr(16'h2600), 8'(rng.next()),
                                  20'(rng.next())));
      flow.list.push_back(l4_hdr(PH_UDP, 16'(rng.next()), 16'(rng.next())));
      flow.lengths = '{64, 65};
    end
    1: begin
      flow.list.push_back(l2_hdr({8'h02, 40'(rng.next())}, {8'h02, 40'(rng.next())}, 0));
      flow.list.push_back(ip6_hdr(v6_addr(16'hFE80), v6_addr(16'h2001), 8'h0, 20'(rng.next())));
      flow.list.push_back(l4_hdr(PH_ICMP6, 16'(rng.range(128, 136)), 16'h0));
      flow.lengths = '{64, 65};
    end
    2: begin
      flow.list.push_back(l2_hdr({8'h02, 40'(rng.next())}, {8'h02, 40'(rng.next())}, 0));
      flow.list.push_back(ip4_hdr(rng.next(), rng.next()));
      flow.list.push_back(outer_udp);
      flow.list.push_back(vxlan_hdr(24'(rng.next())));
      flow.list.push_back(l2_hdr({8'h02, 40'(rng.next())}, {8'h02, 40'(rng.next())}, 0));
      flow.lengths = '{64, 65};
    end
    3: begin
      flow.list.push_back(l2_hdr({8'h02, 40'(rng.next())}, {8'h02, 40'(rng.next())}, 0));
      flow.list.push_back(ip4_hdr(rng.next(), rng.next()));
      flow.list.push_back(outer_udp);
      flow.list.push_back(vxlan_hdr(24'(rng.next())));
      flow.list.push_back(random_l2(1));
      flow.list.push_back(ip4_hdr(rng.next(), rng.next(), 8'(rng.next())));
      flow.list.push_back(l4_hdr(PH_UDP, 16'(rng.next()), 16'(rng.next())));
      flow.lengths = '{96, 97};
    end
    default: begin
      flow.list.push_back(random_l2(1));
      flow.list.push_back(ip6_hdr(v6_addr(16'h2001), v6_addr(16'h2001)));
      outer_udp.udp_zero_check = 1'b0;
      flow.list.push_back(outer_udp);
      flow.list.push_back(vxlan_hdr(24'(rng.next())));
      flow.list.push_back(l2_hdr({8'h02, 40'(rng.next())}, {8'h02, 40'(rng.next())}, 0));
      flow.list.push_back(ip6_hdr(v6_addr(16'h2600), v6_addr(16'h2600), 8'(rng.next()),
                                  20'(rng.next())));
      flow.list.push_back(l4_hdr(PH_TCP, 16'(rng.next()), 16'(rng.next())));
      flow.lengths = '{160, 161};
    end
  endcase
  return flow;
endfunction

function automatic int hdrs_recorded(input phdr_q_t list);
  /* verilator no_inline_task */
  return list.size();
endfunction

// Actions for frames whose key is not the release 1.0 key: outer Ethernet
// edits only, with every kind of disposition
function automatic inv_action_t l2_action();
  inv_action_t action;
  action = '0;
  action.kind = rng.chance(10) ? ACT_DROP : rng.chance(10) ? ACT_TO_HOST : ACT_FORWARD;
  action.queue = 8'(rng.next());
  action.set_eth_dst = rng.chance(50);
  action.eth_dst = {8'h02, 40'(rng.next())};
  action.set_eth_src = rng.chance(30);
  action.eth_src = {8'h02, 40'(rng.next())};
  action.vlan_op = rng.chance(20) ? VLAN_PUSH : VLAN_KEEP;
  action.vlan_tci = 16'(rng.next());
  return action;
endfunction

task automatic add_pflow_rule(inout pflow_t flow, input int unit, input int unsigned prio);
  inv_cmd_rec rec;
  inv_key_t key;
  key = key_of_hdrs(flow.list, hdrs_recorded(flow.list), 0, no_flags());
  flow.unit = unit;
  flow.rule_id = alloc_rule();
  if (unit >= 0) begin
    exact_insert(unit, key, flow.rule_id, prio, l2_action(), 0, rec);
  end else begin
    inv_key_t mask;
    mask = full_mask();
    mask.in_port = '0;
    tcam_write(alloc_slot(), key, mask, flow.rule_id, prio, l2_action(), 1'b0, 0, rec);
  end
  flow.rec = rec;
endtask

task automatic send_pflow(input int unsigned port, input pflow_t flow);
  inv_frame frame;
  send_parsed(port, flow.list, int'(flow.lengths[rng.below(flow.lengths.size())]),
              hdrs_recorded(flow.list), no_flags(), frame);
endtask

// every exact bank and the ternary table hold a rule that frames hit
task automatic check_pflow_units();
  for (int unit = -1; unit < int'(NUM_BANKS); unit++) begin
    longint unsigned packets;
    packets = 0;
    foreach (pflows[idx]) begin
      if (pflows[idx].unit == unit && pflows[idx].rec != null && pflows[idx].rec.done &&
          pflows[idx].rec.status == ST_OK) begin
        inv_counter counter;
        counter = model.counter_of(pflows[idx].rule_id);
        packets += counter.packets_low;
      end
    end
    check(packets > 0, $sformatf("no frame hit a rule of unit %0d (-1 is the ternary table)",
                                 unit));
  end
  foreach (pflows[idx]) begin
    if (pflows[idx].unit != -2 && pflows[idx].rec != null && pflows[idx].rec.done &&
        pflows[idx].rec.status == ST_OK) begin
      check_stats(pflows[idx].rule_id);
    end
  end
endtask

// =============================================================================
// line_rate_v6
// =============================================================================
// Both ports run 64-byte and 65-byte IPv6 frames and VXLAN frames over IPv4
// and IPv6 at line rate, with rules on their keys in every bank and the
// ternary table, one insert every 500 cycles and misses that carry their key
// in the exception record.
task automatic test_line_rate_v6();
  int unsigned count;
  int unsigned first_future;
  bit traffic_done;
  count = frames_or(1500);
  start_v6();
  check_latency = 1'b1;
  pflows.delete();

  // installed flows, each bank and the ternary table at least once
  for (int idx = 0; idx < int'(4 * NUM_BANKS + 8); idx++) begin
    pflow_t flow;
    int unit;
    flow = random_pflow(idx % 5);
    unit = (idx < int'(NUM_BANKS) + 1) ? idx - 1 :
        rng.chance(25) ? -1 : int'(rng.below(NUM_BANKS));
    add_pflow_rule(flow, unit, 1 + rng.below(1000));
    pflows.push_back(flow);
    if (u_host.outstanding.size() > 4) u_host.wait_all(100000);
  end
  u_host.wait_all(100000);

  // flows whose rules come during the traffic
  first_future = pflows.size();
  for (int idx = 0; idx < int'(count * 4 / 500) + 2; idx++) begin
    pflows.push_back(random_pflow(int'(rng.below(5))));
  end

  traffic_done = 1'b0;
  fork
    begin
      for (int idx = 0; idx < int'(count); idx++) begin
        for (int port = 0; port < 2; port++) begin
          if (rng.chance(5)) send_pflow(port, random_pflow(int'(rng.below(5))));
          else send_pflow(port, pflows[rng.below(pflows.size())]);
        end
      end
      wait_sources();
      traffic_done = 1'b1;
    end
    begin
      int unsigned next;
      next = first_future;
      while (!traffic_done && next < pflows.size()) begin
        longint start;
        start = cycle;
        add_pflow_rule(pflows[next], int'(rng.below(NUM_BANKS)), 1 + rng.below(1000));
        next++;
        while (cycle - start < 500 && !traffic_done) @(posedge clk);
      end
    end
  join
  settle();
  print_latency();
  check_pflow_units();
endtask

// =============================================================================
// must_parse
// =============================================================================
// Every frame kind that the IPv6 and VXLAN graph must parse in full, back to
// back and then paced with every beat as late as the stream rules allow.
// Each frame misses, so its record carries its key.
task automatic must_parse_kinds(ref phdr_q_t kinds[$], ref int lengths[$]);
  phdr_q_t list;
  logic [127:0] src6;
  logic [127:0] dst6;
  src6 = 128'h2001_0db8_0000_0000_0000_0000_0000_0001;
  dst6 = 128'h2600_0000_0000_0000_0000_0000_0000_0002;
  kinds.delete();
  lengths.delete();

  // IPv4, zero to two tags, with options
  for (int tags = 0; tags <= 2; tags++) begin
    list.delete();
    list.push_back(l2_hdr(48'h0200_0000_0101, 48'h0200_0000_0102, tags, 16'hA00B, 16'h300C));
    list.push_back(ip4_hdr(32'h0A01_0203, 32'h2601_0203, 8'hB8));
    list.push_back(l4_hdr(tags == 1 ? PH_UDP : PH_TCP, 16'd1234 + 16'(tags), 16'd80));
    kinds.push_back(list);
    lengths.push_back(80);
  end
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_0201, 48'h0200_0000_0202, 2, 16'h0005, 16'h0006));
  list.push_back(ip4_hdr(32'hC0A8_0001, 32'hC0A8_0002));
  list[1].ip_options = 40;
  list.push_back(l4_hdr(PH_TCP, 16'd5555, 16'd443));
  kinds.push_back(list);
  lengths.push_back(120);
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_0301, 48'h0200_0000_0302, 0));
  list.push_back(ip4_hdr(32'h0A00_0009, 32'h0A00_000A));
  list.push_back(l4_hdr(PH_ICMP, 16'd8, 16'd0));
  kinds.push_back(list);
  lengths.push_back(60);

  // IPv6 with TCP, UDP and ICMPv6, zero to two tags
  for (int tags = 0; tags <= 2; tags++) begin
    phdr_e upper;
    upper = (tags == 0) ? PH_TCP : (tags == 1) ? PH_UDP : PH_ICMP6;
    list.delete();
    list.push_back(l2_hdr(48'h0200_0000_0401, 48'h0200_0000_0402, tags, 16'h6123, 16'h0456));
    list.push_back(ip6_hdr(src6 + 128'(tags), dst6, 8'hB9, 20'hABCDE));
    list.push_back(l4_hdr(upper, 16'd40000, (upper == PH_ICMP6) ? 16'd0 : 16'd53));
    if (upper == PH_ICMP6) list[2].l4_src = 16'd135;
    kinds.push_back(list);
    lengths.push_back(100);
  end

  // IPv6 with each extension header before TCP
  for (int kind = 0; kind < 5; kind++) begin
    phdr_e ext;
    int bytes;
    ext = (kind == 0) ? PH_HBH : (kind == 1) ? PH_ROUTING : (kind == 2) ? PH_DEST :
        (kind == 3) ? PH_FRAG : PH_AH;
    bytes = (ext == PH_AH) ? 24 : (ext == PH_FRAG) ? 8 : 16;
    list.delete();
    list.push_back(l2_hdr(48'h0200_0000_0501, 48'h0200_0000_0502, 1, 16'h2007));
    list.push_back(ip6_hdr(src6, dst6 + 128'(kind), 8'h20, 20'h00001));
    if (ext == PH_FRAG) list.push_back(frag_hdr(13'h0, 1'b1));
    else list.push_back(ext_hdr(ext, bytes));
    list.push_back(l4_hdr(PH_TCP, 16'd2222, 16'd8080 + 16'(kind)));
    kinds.push_back(list);
    lengths.push_back(140);
  end

  // a chain of three extension headers
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_0601, 48'h0200_0000_0602, 0));
  list.push_back(ip6_hdr(src6, dst6, 8'h00, 20'h12345));
  list.push_back(ext_hdr(PH_HBH, 8));
  list.push_back(ext_hdr(PH_ROUTING, 24));
  list.push_back(ext_hdr(PH_DEST, 8));
  list.push_back(l4_hdr(PH_UDP, 16'd1000, 16'd2000));
  kinds.push_back(list);
  lengths.push_back(130);

  // VXLAN over IPv4 and IPv6, inner IPv4 and IPv6
  for (int outer = 0; outer < 2; outer++) begin
    for (int inner = 0; inner < 2; inner++) begin
      list.delete();
      list.push_back(l2_hdr(48'h0200_0000_0701, 48'h0200_0000_0702, outer, 16'h0064));
      if (outer == 0) list.push_back(ip4_hdr(32'h0AFF_0001, 32'h0AFF_0002));
      else list.push_back(ip6_hdr(src6, dst6));
      list.push_back(l4_hdr(PH_UDP, 16'd50000 + 16'(2 * outer + inner), VXLAN_PORT));
      list.push_back(vxlan_hdr(24'h10_2030 + 24'(2 * outer + inner)));
      list.push_back(l2_hdr(48'h0200_0000_0801, 48'h0200_0000_0802, inner, 16'h0C81));
      if (inner == 0) list.push_back(ip4_hdr(32'hAC10_0001, 32'hAC10_0002, 8'h28));
      else list.push_back(ip6_hdr(dst6, src6, 8'h48, 20'hF00D1));
      list.push_back(l4_hdr(inner == 0 ? PH_TCP : PH_UDP, 16'd7000, 16'd7001));
      kinds.push_back(list);
      lengths.push_back(180);
    end
  end

  // the eight-step frame: a tag on each Ethernet header and an extension
  // header in the inner IPv6 frame, inner L4 at byte 140
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_0901, 48'h0200_0000_0902, 1, 16'h4011));
  list.push_back(ip6_hdr(src6, dst6, 8'h00, 20'h00777));
  list.push_back(l4_hdr(PH_UDP, 16'd49999, VXLAN_PORT));
  list.push_back(vxlan_hdr(24'hABCDEF));
  list.push_back(l2_hdr(48'h0200_0000_0A01, 48'h0200_0000_0A02, 1, 16'hE022));
  list.push_back(ip6_hdr(dst6 ^ 128'h55, src6 ^ 128'hAA, 8'hFC, 20'h0BEEF));
  list.push_back(ext_hdr(PH_HBH, 8));
  list.push_back(l4_hdr(PH_TCP, 16'd443, 16'd61000));
  kinds.push_back(list);
  lengths.push_back(200);
endtask

localparam int unsigned PARSE_GROUP = 8;
localparam int unsigned PARSE_GROUP_GAP = 80;

// frames of a list in groups of eight per port, each group back to back
// and the groups spaced so that every record finds a token
task automatic send_groups(input phdr_q_t kinds[$], input int lengths[$], input bit both_ports);
  int sent;
  sent = 0;
  foreach (kinds[idx]) begin
    for (int port = 0; port < (both_ports ? 2 : 1); port++) begin
      inv_frame frame;
      send_parsed(port, kinds[idx], lengths[idx], kinds[idx].size(), no_flags(), frame);
    end
    sent++;
    if (sent % PARSE_GROUP == 0) begin
      wait_sources();
      repeat (PARSE_GROUP_GAP) @(posedge clk);
    end
  end
  wait_sources();
  repeat (PARSE_GROUP_GAP) @(posedge clk);
endtask

task automatic test_must_parse();
  phdr_q_t kinds[$];
  int lengths[$];
  parse_case_t cases[$];
  int unsigned reset_count;
  int unsigned ipv6_count;
  int unsigned incomplete;
  int unsigned records;
  start_up();
  graph_now = reset_graph();
  set_tokens(0, TOKEN_ROOM_PERIOD, PARSE_GROUP);
  set_tokens(1, TOKEN_ROOM_PERIOD, PARSE_GROUP);
  check_latency = 1'b1;
  must_parse_kinds(kinds, lengths);
  read_parse_cases(cases);

  // scapy cases of the reset graph
  send_parse_cases(cases, 1'b0, reset_count, incomplete);
  settle();

  // the IPv4 kinds give the key of the release 1.0 parse
  foreach (kinds[idx]) begin
    if (kinds[idx][1].kind == PH_IPV4 && kinds[idx].size() == 3) begin
      byte_q_t data;
      int offsets[$];
      inv_key_t want;
      data = build_hdrs(kinds[idx], lengths[idx], offsets);
      want = key_of_hdrs(kinds[idx], kinds[idx].size(), 0, no_flags());
      check(parse_frame(data, 0).key == want, $sformatf(
            "kind %0d: header list key %h, model key %h", idx, want, parse_frame(data, 0).key));
    end
  end

  // IPv6 and VXLAN graph: scapy cases and the frame kinds, back to back
  // and then paced
  program_graph(ipv6_vxlan_graph());
  send_parse_cases(cases, 1'b1, ipv6_count, incomplete);
  send_groups(kinds, lengths, 1'b1);
  settle();
  u_rx0.set_paced(1'b1, 0);
  u_rx1.set_paced(1'b1, 0);
  send_parse_cases(cases, 1'b1, ipv6_count, incomplete);
  send_groups(kinds, lengths, 1'b1);
  settle();
  check(u_rx0.idle_inside > 0 && u_rx1.idle_inside > 0, "paced frames came without idle beats");
  print_latency();
  records = reset_count + 2 * ipv6_count + 4 * kinds.size();
  note($sformatf({"must_parse: %0d reset-graph and %0d IPv6-graph scapy cases (%0d flagged ",
                  "incomplete), %0d frame kinds, %0d records"}, reset_count, ipv6_count,
                 incomplete, kinds.size(), exc_total[0] + exc_total[1]));
  check(reset_count > 0 && ipv6_count > 0, "no scapy parse cases sent");
  check(exc_total[0] + exc_total[1] == records, $sformatf("%0d records, %0d expected",
                                                          exc_total[0] + exc_total[1], records));
endtask

// =============================================================================
// parse_limits
// =============================================================================
// Frames that end the parse early: an eleventh stage, headers past the
// window, truncated headers and malformed IP headers. Each misses and its
// record carries the flags.
task automatic test_parse_limits();
  phdr_q_t list;
  inv_frame frame;
  logic [127:0] src6;
  logic [127:0] dst6;
  int unsigned sent;
  src6 = 128'h2001_0db8_0000_0000_0000_0000_0000_0011;
  dst6 = 128'h2001_0db8_0000_0000_0000_0000_0000_0022;
  start_v6();
  set_tokens(0, TOKEN_ROOM_PERIOD, PARSE_GROUP);
  set_tokens(1, TOKEN_ROOM_PERIOD, PARSE_GROUP);
  check_latency = 1'b1;
  sent = 0;

  // Ten steps fill the ten stages: L2, IPv6 and eight hop-by-hop headers
  // of 8 bytes, so the UDP step would need an eleventh stage.
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_1101, 48'h0200_0000_1102, 0));
  list.push_back(ip6_hdr(src6, dst6, 8'h00, 20'h11111));
  for (int idx = 0; idx < 8; idx++) list.push_back(ext_hdr(PH_HBH, 8));
  list.push_back(l4_hdr(PH_UDP, 16'd1111, 16'd2222));
  send_parsed(0, list, 140, 10, incomplete_flag(), frame);
  // with seven the UDP step is the tenth and the parse is complete
  list.delete(9);
  send_parsed(1, list, 140, list.size(), no_flags(), frame);

  // a header that ends past the window in a longer frame
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_1201, 48'h0200_0000_1202, 0));
  list.push_back(ip6_hdr(src6, dst6));
  list.push_back(ext_hdr(PH_DEST, 8 * 20));
  list.push_back(l4_hdr(PH_TCP, 16'd1, 16'd2));
  send_parsed(0, list, 300, 2, incomplete_flag(), frame);
  // The same header past the end of a shorter frame is still incomplete,
  // because the window check comes before the frame end check.
  send_parsed(1, list, 150, 2, incomplete_flag(), frame);
  // a header that ends past the window and the end of a long frame
  list[2].ext_bytes = 1024;
  send_parsed(0, list, 400, 2, incomplete_flag(), frame);

  // a routing header at byte 190 that ends past the window
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_1301, 48'h0200_0000_1302, 0));
  list.push_back(ip6_hdr(src6, dst6));
  list.push_back(ext_hdr(PH_HBH, 136));
  list.push_back(ext_hdr(PH_ROUTING, 16));
  list.push_back(l4_hdr(PH_UDP, 16'd3, 16'd4));
  send_parsed(0, list, 260, 3, incomplete_flag(), frame);
  // UDP at byte 190, whose destination port lies at bytes 192 and 193
  list[2].ext_bytes = 128;
  list[3].ext_bytes = 8;
  send_parsed(1, list, 260, 4, incomplete_flag(), frame);
  // inner UDP of a VXLAN frame at byte 192, after a header ending at the
  // window's end
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_1311, 48'h0200_0000_1312, 0));
  list.push_back(ip4_hdr(32'h0A00_0011, 32'h0A00_0012));
  list.push_back(l4_hdr(PH_UDP, 16'd50003, VXLAN_PORT));
  list.push_back(vxlan_hdr(24'h000999));
  list.push_back(l2_hdr(48'h0200_0000_1321, 48'h0200_0000_1322, 0));
  list.push_back(ip6_hdr(dst6, src6, 8'h44, 20'h00321));
  list.push_back(ext_hdr(PH_HBH, 88));
  list.push_back(l4_hdr(PH_UDP, 16'd5, 16'd6));
  send_parsed(0, list, 240, 7, incomplete_flag(), frame);
  wait_sources();
  repeat (PARSE_GROUP_GAP) @(posedge clk);

  // truncated headers in minimum frames
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_1401, 48'h0200_0000_1402, 0));
  list.push_back(ip6_hdr(src6, dst6));
  list.push_back(l4_hdr(PH_TCP, 16'd5, 16'd6));
  send_parsed(0, list, 60, 2, malformed_flag(), frame);
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_1501, 48'h0200_0000_1502, 2, 16'h0001, 16'h0002));
  list.push_back(ip6_hdr(src6, dst6));
  list.push_back(l4_hdr(PH_UDP, 16'd7, 16'd8));
  send_parsed(1, list, 65, 2, malformed_flag(), frame);
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_1601, 48'h0200_0000_1602, 0));
  list.push_back(ip4_hdr(32'h0A00_0001, 32'h0A00_0002));
  list[1].ip_options = 28;
  list.push_back(l4_hdr(PH_TCP, 16'd9, 16'd10));
  send_parsed(0, list, 70, 2, malformed_flag(), frame);
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_1701, 48'h0200_0000_1702, 0));
  list.push_back(ip4_hdr(32'h0A00_0003, 32'h0A00_0004));
  list.push_back(l4_hdr(PH_UDP, 16'd50001, VXLAN_PORT));
  list.push_back(vxlan_hdr(24'h000777));
  list.push_back(l2_hdr(48'h0200_0000_1801, 48'h0200_0000_1802, 0));
  list.push_back(ip6_hdr(src6, dst6));
  send_parsed(1, list, 100, 5, malformed_flag(), frame);
  wait_sources();
  repeat (PARSE_GROUP_GAP) @(posedge clk);

  // malformed IP headers: IPv4 version 5, IPv4 IHL 4, IPv6 version 4
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_1901, 48'h0200_0000_1902, 0));
  list.push_back(ip4_hdr(32'h0A00_0005, 32'h0A00_0006));
  list[1].first_byte = 8'h55;
  list.push_back(l4_hdr(PH_TCP, 16'd11, 16'd12));
  send_parsed(0, list, 80, 1, malformed_flag(), frame);
  list[1].first_byte = 8'h44;
  send_parsed(1, list, 80, 1, malformed_flag(), frame);
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_1A01, 48'h0200_0000_1A02, 1, 16'h0123));
  list.push_back(ip6_hdr(src6, dst6));
  list[1].first_byte = 8'h45;
  list.push_back(l4_hdr(PH_UDP, 16'd13, 16'd14));
  send_parsed(0, list, 80, 1, malformed_flag(), frame);
  // malformed inner IPv6 of a VXLAN frame, the inner Ethernet header kept
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_1B01, 48'h0200_0000_1B02, 0));
  list.push_back(ip6_hdr(src6, dst6));
  list.push_back(l4_hdr(PH_UDP, 16'd50002, VXLAN_PORT));
  list.push_back(vxlan_hdr(24'h000888));
  list.push_back(l2_hdr(48'h0200_0000_1C01, 48'h0200_0000_1C02, 0));
  list.push_back(ip6_hdr(dst6, src6));
  list[5].first_byte = 8'h70;
  list.push_back(l4_hdr(PH_UDP, 16'd15, 16'd16));
  send_parsed(1, list, 160, 5, malformed_flag(), frame);
  // a VXLAN header without its I flag ends the parse after it
  list[5].first_byte = 8'h00;
  list[3].vxlan_flags = 8'h00;
  send_parsed(0, list, 160, 4, no_flags(), frame);
  // an upper-layer protocol without a transition ends the parse with it
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_1D01, 48'h0200_0000_1D02, 0));
  list.push_back(ip6_hdr(src6, dst6));
  list.push_back(ext_hdr(PH_DEST, 8));
  list[2].forced_next = 1'b1;
  list[2].next_header = 8'd50;
  send_parsed(1, list, 100, 3, no_flags(), frame);
  wait_sources();
  repeat (PARSE_GROUP_GAP) @(posedge clk);
  settle();
  print_latency();
  check(exc_total[0] + exc_total[1] == 18, $sformatf("%0d records, 18 expected",
                                                     exc_total[0] + exc_total[1]));
endtask

// =============================================================================
// ipv6_ext
// =============================================================================
// First and non-first IPv6 fragments and each extension header kind, alone
// and behind one another, with ip_proto from the last of them.
task automatic test_ipv6_ext();
  phdr_q_t list;
  inv_frame frame;
  logic [127:0] src6;
  logic [127:0] dst6;
  phdr_e kinds[5];
  src6 = 128'h2001_0db8_aaaa_0000_0000_0000_0000_0001;
  dst6 = 128'h2001_0db8_bbbb_0000_0000_0000_0000_0002;
  kinds = '{PH_HBH, PH_ROUTING, PH_DEST, PH_FRAG, PH_AH};
  start_v6();
  set_tokens(0, TOKEN_ROOM_PERIOD, PARSE_GROUP);
  set_tokens(1, TOKEN_ROOM_PERIOD, PARSE_GROUP);
  check_latency = 1'b1;

  // each kind before UDP and before ICMPv6, on both ports
  foreach (kinds[kind]) begin
    for (int upper = 0; upper < 2; upper++) begin
      list.delete();
      list.push_back(l2_hdr(48'h0200_0000_2101, 48'h0200_0000_2102, upper, 16'h0042));
      list.push_back(ip6_hdr(src6, dst6 + 128'(kind), 8'h10, 20'(kind)));
      if (kinds[kind] == PH_FRAG) list.push_back(frag_hdr(13'h0, 1'b0));
      else list.push_back(ext_hdr(kinds[kind], (kinds[kind] == PH_AH) ? 16 : 8 * (kind + 1)));
      if (upper == 0) list.push_back(l4_hdr(PH_UDP, 16'd100 + 16'(kind), 16'd200));
      else list.push_back(l4_hdr(PH_ICMP6, 16'd128, 16'd0));
      send_parsed(upper, list, 120, list.size(), no_flags(), frame);
    end
  end
  wait_sources();
  repeat (PARSE_GROUP_GAP) @(posedge clk);

  // fragments: first with M set, non-first with and without M, an
  // atomic fragment (offset 0, M clear)
  for (int idx = 0; idx < 4; idx++) begin
    logic [12:0] offset;
    bit more;
    offset = (idx == 0 || idx == 3) ? 13'h0 : 13'(185 * idx);
    more = (idx != 2 && idx != 3);
    list.delete();
    list.push_back(l2_hdr(48'h0200_0000_2201, 48'h0200_0000_2202, 0));
    list.push_back(ip6_hdr(src6, dst6, 8'h00, 20'h0CAFE));
    list.push_back(frag_hdr(offset, more));
    list.push_back(l4_hdr(PH_TCP, 16'd3000, 16'd4000));
    // a non-first fragment ends after its fragment header
    send_parsed(idx % 2, list, 100, (offset != 0) ? 3 : 4, no_flags(), frame);
  end
  // a fragment behind a hop-by-hop header, and headers of every kind chained
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_2301, 48'h0200_0000_2302, 0));
  list.push_back(ip6_hdr(src6, dst6));
  list.push_back(ext_hdr(PH_HBH, 8));
  list.push_back(frag_hdr(13'h10, 1'b1));
  list.push_back(l4_hdr(PH_UDP, 16'd1, 16'd2));
  send_parsed(0, list, 120, 4, no_flags(), frame);
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_2401, 48'h0200_0000_2402, 0));
  list.push_back(ip6_hdr(src6, dst6));
  list.push_back(ext_hdr(PH_HBH, 8));
  list.push_back(ext_hdr(PH_DEST, 8));
  list.push_back(ext_hdr(PH_ROUTING, 8));
  list.push_back(frag_hdr(13'h0, 1'b1));
  list.push_back(ext_hdr(PH_AH, 16));
  list.push_back(ext_hdr(PH_DEST, 8));
  list.push_back(l4_hdr(PH_TCP, 16'd5, 16'd6));
  send_parsed(1, list, 160, list.size(), no_flags(), frame);
  // an IPv6 no-next-header after an extension header
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_2501, 48'h0200_0000_2502, 0));
  list.push_back(ip6_hdr(src6, dst6));
  list.push_back(ext_hdr(PH_HBH, 8));
  send_parsed(0, list, 80, list.size(), no_flags(), frame);
  wait_sources();
  repeat (PARSE_GROUP_GAP) @(posedge clk);
  settle();
  print_latency();
  check(exc_total[0] + exc_total[1] == 17, $sformatf("%0d records, 17 expected",
                                                     exc_total[0] + exc_total[1]));
endtask

// =============================================================================
// dr26_families
// =============================================================================
// An IPv4 rule on 38.0.0.0/8 without eth_type never matches an IPv6 frame
// to 2600::/8, and a release 1.0 rule on the outer ip_dst and UDP port 4789
// keeps hitting a VXLAN frame under the reset graph.
task automatic test_dr26_families();
  phdr_q_t vx;
  phdr_q_t v4;
  phdr_q_t v6;
  inv_frame frame;
  inv_cmd_rec rec;
  inv_key_t key;
  inv_key_t mask;
  inv_frame sent[$];
  logic [TUSER_W-1:0] want[$];
  start_up();
  graph_now = reset_graph();
  setup_profiles();

  // release 1.0 rule on the outer header of a VXLAN frame
  vx.push_back(l2_hdr(48'h0200_0000_3101, 48'h0200_0000_3102, 0));
  vx.push_back(ip4_hdr(32'h0A00_0001, 32'h0A00_0063));
  vx.push_back(l4_hdr(PH_UDP, 16'd50123, VXLAN_PORT));
  vx.push_back(vxlan_hdr(24'h00_1234));
  vx.push_back(l2_hdr(48'h0200_0000_3201, 48'h0200_0000_3202, 0));
  vx.push_back(ip4_hdr(32'hAC10_0001, 32'hAC10_0002));
  vx.push_back(l4_hdr(PH_TCP, 16'd80, 16'd8080));
  key = '0;
  key.ip_dst = {IPV4_MAPPED_PREFIX, 32'h0A00_0063};
  key.l4_dst = VXLAN_PORT;
  mask = '0;
  mask.ip_dst = '1;
  mask.l4_dst = '1;
  tcam_write(1, key, mask, 31, 100, forward_to(7), 1'b0, 0, rec);

  // IPv4 rule on 38.0.0.0/8, eth_type left out
  key = '0;
  key.ip_dst = {IPV4_MAPPED_PREFIX, 32'h2600_0000};
  mask = '0;
  mask.ip_dst = {{(V4_PREFIX + 8) {1'b1}}, {(128 - V4_PREFIX - 8) {1'b0}}};
  tcam_write(2, key, mask, 32, 100, forward_to(9), 1'b0, 0, rec);
  u_host.wait_all(10000);

  v4.push_back(l2_hdr(48'h0200_0000_3301, 48'h0200_0000_3302, 0));
  v4.push_back(ip4_hdr(32'h0A00_0001, 32'h2601_0203));
  v4.push_back(l4_hdr(PH_UDP, 16'd1, 16'd2));
  v6.push_back(l2_hdr(48'h0200_0000_3401, 48'h0200_0000_3402, 0));
  v6.push_back(ip6_hdr(128'h2001_0db8_0000_0000_0000_0000_0000_0001,
                       128'h2600_0000_0000_0000_0000_0000_0000_0001));
  v6.push_back(l4_hdr(PH_UDP, 16'd1, 16'd2));

  // reset graph: the model parse of release 1.0 applies to every frame
  for (int port = 0; port < 2; port++) begin
    byte_q_t data;
    int offsets[$];
    data = build_hdrs(vx, 120, offsets);
    frame = raw_frame(port, data);
    send_frame(frame);
    sent.push_back(frame);
    want.push_back(hit_of(31));
    data = build_hdrs(v4, 64, offsets);
    frame = raw_frame(port, data);
    send_frame(frame);
    sent.push_back(frame);
    want.push_back(hit_of(32));
    data = build_hdrs(v6, 64, offsets);
    frame = raw_frame(port, data);
    send_frame(frame);
    sent.push_back(frame);
    want.push_back('0);
  end
  wait_sources();
  repeat (PARSE_GROUP_GAP) @(posedge clk);
  drain();
  check_tuser(sent, want, "reset graph");
  settle();

  // IPv6 and VXLAN graph: the IPv6 frame still misses the IPv4 rule, the
  // VXLAN frame now gives its inner key and misses the outer rule
  program_graph(ipv6_vxlan_graph());
  sent.delete();
  want.delete();
  for (int port = 0; port < 2; port++) begin
    send_parsed(port, v6, 64, v6.size(), no_flags(), frame);
    sent.push_back(frame);
    want.push_back('0);
    send_parsed(port, v4, 64, v4.size(), no_flags(), frame);
    sent.push_back(frame);
    want.push_back(hit_of(32));
    send_parsed(port, vx, 120, vx.size(), no_flags(), frame);
    sent.push_back(frame);
    want.push_back('0);
  end
  wait_sources();
  repeat (PARSE_GROUP_GAP) @(posedge clk);
  drain();
  check_tuser(sent, want, "IPv6 and VXLAN graph");
  settle();
endtask

// =============================================================================
// Directed edit checks
// =============================================================================
// Frames of these tests are sent outside the scoreboard, because the model
// edits only the release 1.0 headers. Each frame is checked against a
// frame built from the edited header list, or against its record.
typedef struct {
  inv_frame           frame;
  bit                 delivered;
  byte_q_t            want;
  logic [QUEUE_W-1:0] queue;
  int unsigned        rule_id;
  bit                 record;
  inv_exc_reason_e    reason;
  inv_key_t           key;
} edit_case_t;

edit_case_t edit_cases[$];

localparam int unsigned EDIT_COUNTER = 15;

task automatic send_direct(input inv_frame frame);
  if (frame.port == 0) u_rx0.send(frame);
  else u_rx1.send(frame);
endtask

// delivered frames and records of the edit cases, in frame order per port
task automatic check_edit_cases(input string what, input string dump_name);
  inv_out_frame outs[2][$];
  inv_out_frame recs[2][$];
  int unsigned next_out[2];
  int unsigned next_rec[2];
  int dump;
  drain();
  outs[0] = u_tx0.frames;
  outs[1] = u_tx1.frames;
  u_tx0.frames.delete();
  u_tx1.frames.delete();
  foreach (u_exc.frames[idx]) begin
    inv_out_frame out;
    out = u_exc.frames[idx];
    recs[(out.data.size() > HDR_PORT_BYTE) ? int'(out.data[HDR_PORT_BYTE][1]) : 0].push_back(out);
  end
  u_exc.frames.delete();
  next_out = '{0, 0};
  next_rec = '{0, 0};
  dump = 0;
  if (dump_name != "") dump = $fopen(dump_name, "w");

  foreach (edit_cases[idx]) begin
    edit_case_t item;
    int unsigned port;
    item = edit_cases[idx];
    port = item.frame.port;
    if (item.delivered) begin
      if (next_out[port] >= outs[port].size()) begin
        fail($sformatf("%s case %0d port %0d: not delivered", what, idx, port));
      end else begin
        inv_out_frame out;
        int diff;
        out = outs[port][next_out[port]];
        next_out[port]++;
        diff = first_difference(item.want, out.data);
        check(diff < 0 && out.tdest == item.queue && out.tuser == hit_of(item.rule_id),
              $sformatf({"%s case %0d port %0d: len %0d tdest %0d tuser %h, want len %0d ",
                         "tdest %0d tuser %h, first difference at byte %0d (want %s seen %s)"},
                        what, idx, port, out.data.size(), out.tdest, out.tuser, item.want.size(),
                        item.queue, hit_of(item.rule_id), diff,
                        hex_bytes(item.want, (diff > 8) ? diff - 8 : 0, 16),
                        hex_bytes(out.data, (diff > 8) ? diff - 8 : 0, 16)));
        if (dump != 0) $fdisplay(dump, "frame %s", hex_bytes(out.data, 0, out.data.size()));
      end
    end
    if (item.record) begin
      if (next_rec[port] >= recs[port].size()) begin
        fail($sformatf("%s case %0d port %0d: no %s record", what, idx, port, item.reason.name()));
      end else begin
        inv_exc_hdr_t header;
        byte_q_t record;
        inv_out_frame out;
        bit same;
        out = recs[port][next_rec[port]];
        next_rec[port]++;
        header = '0;
        header.meta.reason = item.reason;
        header.meta.port = SRC_W'(port);
        header.meta.hit = 1'b1;
        header.meta.rule_id = RULE_ID_W'(item.rule_id);
        header.meta.length = LEN_W'(item.frame.data.size());
        header.key = item.key;
        record = exc_record_bytes(item.frame.data, header);
        same = (record.size() == out.data.size());
        for (int at = 0; at < record.size() && same; at++) begin
          bit [7:0] mask;
          mask = 8'hFF;
          if (at == HDR_SEQ_BYTE) mask = 8'h01;
          if (at == HDR_PORT_BYTE) mask = 8'hFE;
          if (((record[at] ^ out.data[at]) & mask) != 0) same = 1'b0;
        end
        check(same, $sformatf("%s case %0d port %0d: %s record differs (first byte %0d)", what,
                              idx, port, item.reason.name(), first_difference(record, out.data)));
      end
    end
  end
  if (dump != 0) $fclose(dump);
  for (int port = 0; port < 2; port++) begin
    check(next_out[port] == outs[port].size(), $sformatf(
          "%s port %0d: %0d frames on tx, %0d expected", what, port, outs[port].size(),
          next_out[port]));
    check(next_rec[port] == recs[port].size(), $sformatf(
          "%s port %0d: %0d records, %0d expected", what, port, recs[port].size(),
          next_rec[port]));
  end
endtask

// port counters after the edit cases: hits, TTL drops, host edits, records
task automatic check_edit_counters(input string what);
  for (int port = 0; port < 2; port++) begin
    int unsigned hits;
    int unsigned ttl;
    int unsigned host;
    int unsigned delivered;
    int unsigned records;
    logic [31:0] value;
    hits = 0;
    ttl = 0;
    host = 0;
    delivered = 0;
    records = 0;
    foreach (edit_cases[idx]) begin
      if (edit_cases[idx].frame.port != port) continue;
      hits++;
      if (edit_cases[idx].delivered) delivered++;
      if (edit_cases[idx].record) records++;
      if (edit_cases[idx].record && edit_cases[idx].reason == EXC_TTL) ttl++;
      if (edit_cases[idx].record &&
          edit_cases[idx].reason inside {EXC_TUNNEL_EDIT, EXC_REACH}) begin
        host++;
      end
    end
    u_host.reg_read(REG_CNT_BASE + ADDR_W'(port) * REG_CNT_STRIDE + ADDR_W'(4 * C_HITS), value);
    check(value == hits, $sformatf("%s port %0d: HITS %0d, %0d expected", what, port, value, hits));
    u_host.reg_read(REG_CNT_BASE + ADDR_W'(port) * REG_CNT_STRIDE + ADDR_W'(4 * C_TTL), value);
    check(value == ttl, $sformatf("%s port %0d: DROP_TTL %0d, %0d expected", what, port, value,
                                  ttl));
    u_host.reg_read(REG_CNT_BASE + ADDR_W'(port) * REG_CNT_STRIDE + CNT_EDIT_HOST, value);
    check(value == host, $sformatf("%s port %0d: EDIT_HOST %0d, %0d expected", what, port, value,
                                   host));
    u_host.reg_read(REG_CNT_BASE + ADDR_W'(port) * REG_CNT_STRIDE + ADDR_W'(4 * C_EXC_SENT),
                    value);
    check(value == records, $sformatf("%s port %0d: EXC_SENT %0d, %0d expected", what, port, value,
                                      records));
    u_host.reg_read(REG_CNT_BASE + ADDR_W'(port) * REG_CNT_STRIDE + ADDR_W'(4 * C_MISSES), value);
    check(value == 0, $sformatf("%s port %0d: MISSES %0d, 0 expected", what, port, value));
    note($sformatf("%s port %0d: %0d hits, %0d delivered, %0d records, %0d TTL, %0d host edits",
                   what, port, hits, delivered, records, ttl, host));
  end
endtask

// one edit case: a rule on the frame's key with the action, the frame, and
// what the frame must become
task automatic edit_case(input int unsigned port, input phdr_q_t list, input int length,
                         input inv_action_t action, input bit delivered,
                         input phdr_q_t edited, input bit record,
                         input inv_exc_reason_e reason);
  edit_case_t item;
  inv_cmd_rec rec;
  int offsets[$];
  int rule_id;
  inv_key_t mask;
  item.key = key_of_hdrs(list, list.size(), port, no_flags());
  rule_id = 40 + edit_cases.size();
  mask = full_mask();
  tcam_write(edit_cases.size(), item.key, mask, rule_id, 500, action, 1'b0, 0, rec);
  u_host.wait_all(10000);
  item.frame = raw_frame(port, build_hdrs(list, length, offsets));
  item.delivered = delivered;
  item.want = build_hdrs(edited, length, offsets);
  item.queue = action.queue;
  item.rule_id = rule_id;
  item.record = record;
  item.reason = reason;
  edit_cases.push_back(item);
endtask

// every edit case against the model's outcome, once its rule is installed
task automatic check_edit_model(input string what);
  foreach (edit_cases[idx]) begin
    edit_case_t item;
    inv_parse_t parsed;
    inv_outcome outcome;
    item = edit_cases[idx];
    parsed = parse_frame_graph(item.frame.data, item.frame.port, graph_now);
    outcome = frame_outcome(item.frame.data, parsed, model.lookup(parsed.key, model.version),
                            port_cfg[item.frame.port]);
    check(parsed.key == item.key, $sformatf("%s case %0d: model key %h, expected %h", what, idx,
                                            parsed.key, item.key));
    check(outcome.forwards() == item.delivered && outcome.record == item.record &&
            (!item.record || outcome.reason == item.reason) &&
            (!item.delivered || first_difference(outcome.data, item.want) < 0),
          $sformatf({"%s case %0d: model gives %s record %0d reason %s, expected delivered %0d ",
                     "record %0d reason %s (first byte difference %0d)"},
                    what, idx, outcome.describe(), outcome.record, outcome.reason.name(),
                    item.delivered, item.record, item.reason.name(),
                    first_difference(outcome.data, item.want)));
  end
endtask

// the tag operation of an action on an expected frame
function automatic byte_q_t tag_op(input byte_q_t data, input inv_action_t action,
                                   input bit outer_tagged);
  /* verilator no_inline_task */
  byte_q_t out;
  out = data;
  if (action.vlan_op == VLAN_SET && outer_tagged) put_word(out, 14, action.vlan_tci);
  if (action.vlan_op == VLAN_PUSH) begin
    out.insert(12, action.vlan_tci[7:0]);
    out.insert(12, action.vlan_tci[15:8]);
    out.insert(12, 8'h00);
    out.insert(12, 8'h81);
  end
  if (action.vlan_op == VLAN_POP && outer_tagged) begin
    for (int idx = 0; idx < 4; idx++) out.delete(12);
  end
  return out;
endfunction

// =============================================================================
// dr27_tunnel_edits
// =============================================================================
// VXLAN frames hit rules on their inner key with each edit kind. Ethernet
// and tag edits act exactly on the outer Ethernet header; IP and L4 edits
// send the frame to the host with a TUNNEL_EDIT record.
task automatic test_dr27_tunnel_edits();
  phdr_q_t base[2];
  logic [127:0] src6;
  logic [127:0] dst6;
  int edit_kinds;
  src6 = 128'h2001_0db8_cccc_0000_0000_0000_0000_0001;
  dst6 = 128'h2001_0db8_dddd_0000_0000_0000_0000_0002;
  start_v6();
  edit_cases.delete();

  // over IPv4 with an outer tag and an inner tag, over IPv6 untagged
  base[0].push_back(l2_hdr(48'h0200_0000_4101, 48'h0200_0000_4102, 1, 16'h2005));
  base[0].push_back(ip4_hdr(32'h0A00_0001, 32'h0A00_0002));
  base[0].push_back(l4_hdr(PH_UDP, 16'd50000, VXLAN_PORT));
  base[0].push_back(vxlan_hdr(24'h00_4242));
  base[0].push_back(l2_hdr(48'h0200_0000_4201, 48'h0200_0000_4202, 1, 16'h0077));
  base[0].push_back(ip4_hdr(32'hAC10_0001, 32'hAC10_0002, 8'h00));
  base[0].push_back(l4_hdr(PH_TCP, 16'd1234, 16'd80));
  base[1].push_back(l2_hdr(48'h0200_0000_4301, 48'h0200_0000_4302, 0));
  base[1].push_back(ip6_hdr(src6, dst6));
  base[1].push_back(l4_hdr(PH_UDP, 16'd50001, VXLAN_PORT));
  base[1].push_back(vxlan_hdr(24'h00_4343));
  base[1].push_back(l2_hdr(48'h0200_0000_4401, 48'h0200_0000_4402, 0));
  base[1].push_back(ip6_hdr(dst6, src6));
  base[1].push_back(l4_hdr(PH_UDP, 16'd5353, 16'd53));

  edit_kinds = 0;
  for (int variant = 0; variant < 2; variant++) begin
    for (int kind = 0; kind < 11; kind++) begin
      phdr_q_t list;
      phdr_q_t edited;
      inv_action_t action;
      bit l2_edit;
      int length;
      list = base[variant];
      // a distinct inner flow per case
      list[6].l4_src = 16'd1000 + 16'(kind);
      edited = list;
      action = forward_to(16 + kind);
      l2_edit = 1'b1;
      case (kind)
        0: begin
          action.set_eth_dst = 1'b1;
          action.eth_dst = 48'h0200_00AA_0001;
          edited[0].eth_dst = action.eth_dst;
        end
        1: begin
          action.set_eth_src = 1'b1;
          action.eth_src = 48'h0200_00AA_0002;
          edited[0].eth_src = action.eth_src;
        end
        2: begin
          action.vlan_op = VLAN_SET;
          action.vlan_tci = 16'hB00C;
        end
        3: begin
          action.vlan_op = VLAN_PUSH;
          action.vlan_tci = 16'h3123;
        end
        4: begin
          action.vlan_op = VLAN_POP;
        end
        5: begin
          action.set_ip_src = 1'b1;
          action.ip_src = 32'hC633_6401;
          l2_edit = 1'b0;
        end
        6: begin
          action.set_ip_dst = 1'b1;
          action.ip_dst = 32'hC633_6402;
          l2_edit = 1'b0;
        end
        7: begin
          action.set_dscp = 1'b1;
          action.dscp = 6'd46;
          l2_edit = 1'b0;
        end
        8: begin
          action.set_l4_src = 1'b1;
          action.l4_src = 16'd8080;
          l2_edit = 1'b0;
        end
        9: begin
          action.set_l4_dst = 1'b1;
          action.l4_dst = 16'd8080;
          l2_edit = 1'b0;
        end
        default: begin
          action.dec_ttl = 1'b1;
          action.set_eth_dst = 1'b1;
          action.eth_dst = 48'h0200_00AA_0003;
          l2_edit = 1'b0;
        end
      endcase
      length = (variant == 0) ? 120 : 150;
      edit_case(variant, list, length, action, l2_edit, edited, !l2_edit, EXC_TUNNEL_EDIT);
      // the tag operation on the expected bytes
      if (l2_edit) begin
        edit_cases[$].want = tag_op(edit_cases[$].want, action, list[0].tags != 0);
      end
      edit_kinds++;
    end
  end

  check_edit_model("tunnel edits");

  // frames spaced so that every record finds a token
  foreach (edit_cases[idx]) begin
    send_direct(edit_cases[idx].frame);
    repeat (40) @(posedge clk);
  end
  wait_sources();
  check_edit_cases("tunnel edits", "tunnel_edits_out.txt");
  check_edit_counters("tunnel edits");
endtask

// =============================================================================
// rewrite_v6
// =============================================================================
// Edits on IPv6 and tunneled frames, each frame checked byte for byte
// against a frame built with the new field values and its checksums
// computed from scratch. Frames that an edit may not touch end in records.
task automatic test_rewrite_v6();
  logic [127:0] src6;
  logic [127:0] dst6;
  phdr_q_t list;
  phdr_q_t edited;
  inv_action_t action;
  string dump_name;
  src6 = 128'h2001_0db8_eeee_0000_0000_0000_0000_0001;
  dst6 = 128'h2001_0db8_ffff_0000_0000_0000_0000_0002;
  start_v6();
  edit_cases.delete();

  // DSCP on IPv6 TCP, ECN kept
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_5101, 48'h0200_0000_5102, 1, 16'h0010));
  list.push_back(ip6_hdr(src6, dst6, 8'h13, 20'h54321));
  list.push_back(l4_hdr(PH_TCP, 16'd1000, 16'd2000));
  edited = list;
  action = forward_to(1);
  action.set_dscp = 1'b1;
  action.dscp = 6'd34;
  edited[1].tos = {6'd34, 2'b11};
  edit_case(0, list, 100, action, 1'b1, edited, 1'b0, EXC_MISS);

  // hop limit decrement with a MAC rewrite, no checksum changes
  list[1].ttl = 8'd2;
  list[2].l4_src = 16'd1001;
  edited = list;
  edited[1].ttl = 8'd1;
  action = forward_to(2);
  action.dec_ttl = 1'b1;
  action.set_eth_src = 1'b1;
  action.eth_src = 48'h0200_00BB_0001;
  edited[0].eth_src = action.eth_src;
  edit_case(1, list, 100, action, 1'b1, edited, 1'b0, EXC_MISS);

  // L4 ports on IPv6 TCP and UDP, checksums updated
  list[1].ttl = 8'd64;
  list[2].l4_src = 16'd1002;
  edited = list;
  action = forward_to(3);
  action.set_l4_src = 1'b1;
  action.l4_src = 16'd3333;
  action.set_l4_dst = 1'b1;
  action.l4_dst = 16'd4444;
  edited[2].l4_src = 16'd3333;
  edited[2].l4_dst = 16'd4444;
  edit_case(0, list, 100, action, 1'b1, edited, 1'b0, EXC_MISS);
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_5201, 48'h0200_0000_5202, 0));
  list.push_back(ip6_hdr(src6, dst6));
  list.push_back(ext_hdr(PH_DEST, 8));
  list.push_back(l4_hdr(PH_UDP, 16'd5000, 16'd6000));
  edited = list;
  edited[3].l4_dst = 16'd6001;
  action = forward_to(4);
  action.set_l4_dst = 1'b1;
  action.l4_dst = 16'd6001;
  edit_case(1, list, 90, action, 1'b1, edited, 1'b0, EXC_MISS);

  // IPv4 address edits do not apply to IPv6, the rest of the action does
  list[3].l4_dst = 16'd6002;
  edited = list;
  edited[0].eth_dst = 48'h0200_00BB_0002;
  action = forward_to(5);
  action.set_ip_src = 1'b1;
  action.ip_src = 32'h0102_0304;
  action.set_ip_dst = 1'b1;
  action.ip_dst = 32'h0506_0708;
  action.set_eth_dst = 1'b1;
  action.eth_dst = 48'h0200_00BB_0002;
  edit_case(0, list, 90, action, 1'b1, edited, 1'b0, EXC_MISS);

  // a hop limit of 1 is dropped with a TTL record
  list[1].ttl = 8'd1;
  list[3].l4_dst = 16'd6003;
  action = forward_to(6);
  action.dec_ttl = 1'b1;
  edit_case(1, list, 90, action, 1'b0, list, 1'b1, EXC_TTL);

  // a TCP checksum past byte 127 sends the frame to the host
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_5301, 48'h0200_0000_5302, 0));
  list.push_back(ip6_hdr(src6, dst6));
  list.push_back(ext_hdr(PH_HBH, 64));
  list.push_back(l4_hdr(PH_TCP, 16'd7000, 16'd7001));
  action = forward_to(7);
  action.set_l4_dst = 1'b1;
  action.l4_dst = 16'd7002;
  edit_case(0, list, 160, action, 1'b0, list, 1'b1, EXC_REACH);
  // a DSCP edit of the same frame is within reach
  list[3].l4_src = 16'd7003;
  edited = list;
  edited[1].tos = {6'd10, 2'b00};
  action = forward_to(8);
  action.set_dscp = 1'b1;
  action.dscp = 6'd10;
  edit_case(1, list, 160, action, 1'b1, edited, 1'b0, EXC_MISS);

  // VXLAN over IPv6: a tag push on the outer header, and an L4 edit
  list.delete();
  list.push_back(l2_hdr(48'h0200_0000_5401, 48'h0200_0000_5402, 0));
  list.push_back(ip6_hdr(src6, dst6));
  list.push_back(l4_hdr(PH_UDP, 16'd50100, VXLAN_PORT));
  list.push_back(vxlan_hdr(24'h00_5454));
  list.push_back(l2_hdr(48'h0200_0000_5501, 48'h0200_0000_5502, 0));
  list.push_back(ip4_hdr(32'hAC10_0101, 32'hAC10_0102));
  list.push_back(l4_hdr(PH_UDP, 16'd9000, 16'd9001));
  action = forward_to(9);
  action.vlan_op = VLAN_PUSH;
  action.vlan_tci = 16'h0ABC;
  edit_case(0, list, 130, action, 1'b1, list, 1'b0, EXC_MISS);
  edit_cases[$].want = tag_op(edit_cases[$].want, action, 1'b0);
  list[6].l4_src = 16'd9002;
  action = forward_to(10);
  action.set_l4_src = 1'b1;
  action.l4_src = 16'd1;
  edit_case(1, list, 130, action, 1'b0, list, 1'b1, EXC_TUNNEL_EDIT);
  check_edit_model("IPv6 edits");
  nic_rewrite_cases();

  foreach (edit_cases[idx]) begin
    send_direct(edit_cases[idx].frame);
    repeat (40) @(posedge clk);
  end
  wait_sources();
  // delivered frames for the checksum check of tshark
  if (!$value$plusargs("rewrite_dump=%s", dump_name)) dump_name = "rewrite_v6_out.txt";
  check_edit_cases("IPv6 edits", dump_name);
  check_edit_counters("IPv6 edits");
endtask

// =============================================================================
// Case files
// =============================================================================
function automatic string case_folder(string path);
  /* verilator no_inline_task */
  for (int index = path.len() - 1; index >= 0; index--) begin
    if (path[index] == "/") return path.substr(0, index);
  end
  return "./";
endfunction

function automatic byte_q_t hex_to_bytes(input string text);
  /* verilator no_inline_task */
  byte_q_t data;
  for (int idx = 0; idx + 1 < text.len(); idx += 2) begin
    data.push_back({4'(text.substr(idx, idx).atohex()),
                    4'(text.substr(idx + 1, idx + 1).atohex())});
  end
  return data;
endfunction

function automatic logic [511:0] hex_to_wide(input string text);
  /* verilator no_inline_task */
  logic [511:0] value;
  value = '0;
  for (int idx = 0; idx < text.len(); idx++) begin
    value = {value[507:0], 4'(text.substr(idx, idx).atohex())};
  end
  return value;
endfunction

// the parse cases of scapy, each key also checked against the model
task automatic read_parse_cases(ref parse_case_t cases[$]);
  string path;
  string line;
  int handle;
  inv_graph graphs[2];
  graphs[0] = reset_graph();
  graphs[1] = ipv6_vxlan_graph();
  path = {case_folder(`__FILE__), "../../tests/cases/parse_keys.txt"};
  void'($value$plusargs("parse_cases=%s", path));
  handle = $fopen(path, "r");
  check(handle != 0, $sformatf("cannot open %s", path));
  if (handle == 0) return;
  while ($fgets(line, handle) != 0) begin
    string name;
    string graph;
    string frame_hex;
    string key_hex;
    int port;
    parse_case_t item;
    inv_key_t model_key;
    if ($sscanf(line, "case %s %s %d %s %s", name, graph, port, frame_hex, key_hex) != 5) continue;
    item.name = name;
    item.ipv6_graph = (graph != "reset");
    item.port = port;
    item.data = hex_to_bytes(frame_hex);
    item.key = hex_to_wide(key_hex);
    model_key = parse_frame_graph(item.data, port, graphs[item.ipv6_graph]).key;
    check(model_key == item.key, $sformatf("parse case %s: model key %h, scapy key %h", name,
                                           model_key, item.key));
    cases.push_back(item);
  end
  $fclose(handle);
  note($sformatf("%0d parse cases read from %s", cases.size(), path));
endtask

// parse cases of one graph in groups of eight a port
task automatic send_parse_cases(input parse_case_t cases[$], input bit ipv6_graph,
                                output int unsigned count, output int unsigned incomplete);
  int unsigned in_group[2];
  in_group = '{0, 0};
  count = 0;
  incomplete = 0;
  foreach (cases[idx]) begin
    inv_frame frame;
    if (cases[idx].ipv6_graph != ipv6_graph) continue;
    frame = raw_frame(cases[idx].port, cases[idx].data);
    send_frame(frame);
    count++;
    if (cases[idx].key.flags.parse_incomplete) incomplete++;
    in_group[cases[idx].port]++;
    if (in_group[0] == PARSE_GROUP || in_group[1] == PARSE_GROUP) begin
      wait_sources();
      repeat (PARSE_GROUP_GAP) @(posedge clk);
      in_group = '{0, 0};
    end
  end
  wait_sources();
  repeat (PARSE_GROUP_GAP) @(posedge clk);
endtask

// the rewrite cases of scapy under the IPv6 and VXLAN graph
task automatic nic_rewrite_cases();
  string path;
  string line;
  int handle;
  int count;
  path = {case_folder(`__FILE__), "../../tests/cases/nic_rewrite.txt"};
  void'($value$plusargs("rewrite_cases=%s", path));
  handle = $fopen(path, "r");
  check(handle != 0, $sformatf("cannot open %s", path));
  if (handle == 0) return;
  count = 0;
  while ($fgets(line, handle) != 0) begin
    string name;
    string frame_hex;
    string action_hex;
    string outcome;
    string expect_hex;
    edit_case_t item;
    inv_cmd_rec rec;
    logic [235:0] action_word;
    inv_action_t action;
    int unsigned port;
    if ($sscanf(
            line, "case %s %s %s %s %s", name, frame_hex, action_hex, outcome, expect_hex
        ) != 5) begin
      continue;
    end
    action_word = '0;
    for (int idx = 0; idx < action_hex.len(); idx++) begin
      action_word = {action_word[231:0], 4'(action_hex.substr(idx, idx).atohex())};
    end
    action = action_word[233:0];
    port = count % 2;
    item.frame = raw_frame(port, hex_to_bytes(frame_hex));
    item.key = parse_frame_graph(item.frame.data, port, graph_now).key;
    item.delivered = (outcome == "forward" || outcome == "to_host");
    item.want = item.delivered ? hex_to_bytes(expect_hex) : item.frame.data;
    item.queue = action.queue;
    item.rule_id = 40 + edit_cases.size();
    item.record = (outcome != "forward");
    item.reason = (outcome == "to_host") ? EXC_TO_HOST : (outcome == "ttl") ? EXC_TTL :
        (outcome == "reach") ? EXC_REACH : EXC_TUNNEL_EDIT;
    check(outcome inside {"forward", "to_host", "ttl", "reach", "tunnel_edit"}, $sformatf(
          "rewrite case %s: outcome %s unknown", name, outcome));
    tcam_write(edit_cases.size(), item.key, full_mask(), item.rule_id, 500, action, 1'b0, 0, rec);
    u_host.wait_all(10000);
    edit_cases.push_back(item);
    count++;
  end
  $fclose(handle);
  note($sformatf("%0d rewrite cases read from %s", count, path));
  check(count > 0, "no rewrite cases");
  check_edit_model("scapy rewrite cases");
endtask
