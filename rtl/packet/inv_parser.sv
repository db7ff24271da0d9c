// =============================================================================
// inv_parser.sv : header parser and key builder of one port
// =============================================================================

`include "inv_assert.svh"

module inv_parser #(
    parameter logic        [inv_pkg::SRC_W-1:0] PORT       = '0,
    parameter int unsigned                      TAIL_BYTES = 22
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        start_i,
    input  logic                  [ inv_pkg::SEQ_W-1:0] seq_i,
    input  logic                  [inv_pkg::BEAT_W-1:0] head_i,
    input  logic                  [   8*TAIL_BYTES-1:0] tail_i,
    input  logic                  [inv_pkg::BEAT_W-1:0] probe_i,
    output logic                                        probe_tail_o,
    input  logic                                        len_known_i,
    input  logic                  [ inv_pkg::LEN_W-1:0] len_i,
    input  logic                                        end_valid_i,
    input  logic                  [ inv_pkg::SEQ_W-1:0] end_seq_i,
    input  logic                  [ inv_pkg::LEN_W-1:0] end_len_i,
    output logic                                        key_valid_o,
    output inv_pkg::inv_key_req_t                       key_o
);

  import inv_pkg::*;

  `INV_ASSERT_INIT(tail_reaches_ports, TAIL_BYTES >= 22)

  // ===========================================================================
  // Header layout
  // ===========================================================================
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam int unsigned WINDOW_BYTES = BEAT_BYTES + TAIL_BYTES;
  localparam int unsigned L3_BYTES = 64;
  localparam int unsigned AVAIL_W = $clog2(2 * BEAT_BYTES) + 1;
  localparam int unsigned OFFSET_W = 7;

  localparam int unsigned ETH_DST_AT = 0;
  localparam int unsigned ETH_SRC_AT = 6;
  localparam int unsigned ETH_TYPE_AT = 12;
  localparam int unsigned TAG_BYTES = 4;
  localparam int unsigned ETH_HDR = 14;

  localparam int unsigned IP_VER_IHL_AT = 0;
  localparam int unsigned IP_TOS_AT = 1;
  localparam int unsigned IP_FRAG_AT = 6;
  localparam int unsigned IP_PROTO_AT = 9;
  localparam int unsigned IP_SRC_AT = 12;
  localparam int unsigned IP_DST_AT = 16;
  localparam int unsigned IHL_MIN = 5;
  localparam int unsigned IHL_MAX = 15;
  localparam int unsigned L4_BYTES = 4;

  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88A8;
  localparam logic [15:0] TYPE_IPV4 = 16'h0800;
  localparam logic [3:0] IP_V4 = 4'd4;
  localparam logic [7:0] PROTO_ICMP = 8'd1;
  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] PROTO_UDP = 8'd17;

  localparam logic [OFFSET_W-1:0] TCP_HDR = 7'd20;
  localparam logic [OFFSET_W-1:0] UDP_HDR = 7'd8;
  localparam logic [OFFSET_W-1:0] ICMP_HDR = 7'd4;

  typedef logic [WINDOW_BYTES-1:0][7:0] window_t;
  typedef logic [L3_BYTES-1:0][7:0] l3_bytes_t;
  typedef logic [BEAT_BYTES-1:0][7:0] beat_bytes_t;

  function automatic logic is_tpid(input logic [15:0] value);
    return (value == TPID_CTAG) || (value == TPID_STAG);
  endfunction

  // bytes of the transport header that must be present, 0 when none is parsed
  function automatic logic [OFFSET_W-1:0] l4_size(input logic [7:0] proto);
    case (proto)
      PROTO_TCP:  return TCP_HDR;
      PROTO_UDP:  return UDP_HDR;
      PROTO_ICMP: return ICMP_HDR;
      default:    return '0;
    endcase
  endfunction

  // length of a frame still in the pipeline, taken when its last beat passes
  function automatic logic end_match(input logic known, input logic [SEQ_W-1:0] seq,
                                     input logic end_valid, input logic [SEQ_W-1:0] end_seq);
    return !known && end_valid && (end_seq == seq);
  endfunction

  // ===========================================================================
  // Probe of a first beat on the input register
  // ===========================================================================
  // The parse starts without the second beat when every byte the key reads
  // or checks lies in the first, so an idle cycle after the first beat
  // delays only keys whose headers reach into the second beat.
  beat_bytes_t                probe;
  logic                       probe_outer;
  logic                       probe_inner;
  logic        [OFFSET_W-1:0] probe_l3;
  logic        [        15:0] probe_type;
  logic        [         7:0] probe_ver_ihl;
  logic        [         7:0] probe_proto;
  logic        [        12:0] probe_frag;
  logic        [OFFSET_W-1:0] probe_ip_end;
  logic        [OFFSET_W-1:0] probe_l4_end;
  logic                       probe_header_ok;
  logic                       probe_l4_wanted;

  assign probe = beat_bytes_t'(probe_i);
  assign probe_outer = is_tpid({probe[ETH_TYPE_AT], probe[ETH_TYPE_AT+1]});
  assign probe_inner = probe_outer && is_tpid(
      {probe[ETH_TYPE_AT+TAG_BYTES], probe[ETH_TYPE_AT+TAG_BYTES+1]}
  );

  // network header fields of the probe at offset 14, 18 or 22
  always_comb begin
    probe_l3   = OFFSET_W'(ETH_HDR);
    probe_type = {probe[ETH_TYPE_AT], probe[ETH_TYPE_AT+1]};
    if (probe_inner) begin
      probe_l3   = OFFSET_W'(ETH_HDR + 2 * TAG_BYTES);
      probe_type = {probe[ETH_TYPE_AT+2*TAG_BYTES], probe[ETH_TYPE_AT+2*TAG_BYTES+1]};
    end else if (probe_outer) begin
      probe_l3   = OFFSET_W'(ETH_HDR + TAG_BYTES);
      probe_type = {probe[ETH_TYPE_AT+TAG_BYTES], probe[ETH_TYPE_AT+TAG_BYTES+1]};
    end
  end

  always_comb begin
    probe_ver_ihl = '0;
    probe_proto   = '0;
    probe_frag    = '0;
    for (int unsigned tags = 0; tags <= 2; tags++) begin
      if (probe_l3 == OFFSET_W'(ETH_HDR + tags * TAG_BYTES)) begin
        probe_ver_ihl = probe[ETH_HDR+tags*TAG_BYTES+IP_VER_IHL_AT];
        probe_proto = probe[ETH_HDR+tags*TAG_BYTES+IP_PROTO_AT];
        probe_frag = {
          probe[ETH_HDR+tags*TAG_BYTES+IP_FRAG_AT][4:0], probe[ETH_HDR+tags*TAG_BYTES+IP_FRAG_AT+1]
        };
      end
    end
  end

  // l4_size is called from procedural code so that coverage counts its arms
  logic [OFFSET_W-1:0] probe_l4_size;

  always_comb begin
    probe_l4_size = l4_size(probe_proto);
  end

  assign probe_ip_end = probe_l3 + OFFSET_W'({probe_ver_ihl[3:0], 2'b00});
  assign probe_l4_end = probe_ip_end + probe_l4_size;
  assign probe_header_ok = (probe_type == TYPE_IPV4) && (probe_ver_ihl[7:4] == IP_V4)
                        && (probe_ver_ihl[3:0] >= 4'(IHL_MIN));
  assign probe_l4_wanted = (probe_frag == '0) && (probe_l4_size != '0);
  assign probe_tail_o    = probe_header_ok
                        && ((32'(probe_ip_end) > BEAT_BYTES)
                         || (probe_l4_wanted && (32'(probe_l4_end) > BEAT_BYTES)));

  // ===========================================================================
  // Stage 1: Ethernet and tags, network header aligned
  // ===========================================================================
  window_t                  window;
  logic                     tag_outer;
  logic                     tag_inner;
  logic      [        11:0] outer_vlan_id;
  logic      [         2:0] outer_vlan_pcp;
  logic      [        15:0] eth_type;
  l3_bytes_t                l3_bytes;
  logic      [OFFSET_W-1:0] l3_offset;

  assign window = window_t'({tail_i, head_i});
  assign tag_outer = is_tpid({window[ETH_TYPE_AT], window[ETH_TYPE_AT+1]});
  assign tag_inner = tag_outer && is_tpid(
      {window[ETH_TYPE_AT+TAG_BYTES], window[ETH_TYPE_AT+TAG_BYTES+1]}
  );
  assign outer_vlan_pcp = window[ETH_TYPE_AT+2][7:5];
  assign outer_vlan_id = {window[ETH_TYPE_AT+2][3:0], window[ETH_TYPE_AT+3]};

  // A third tag is left unparsed, so its TPID becomes the frame type.
  always_comb begin
    if (tag_inner) begin
      eth_type  = {window[ETH_TYPE_AT+2*TAG_BYTES], window[ETH_TYPE_AT+2*TAG_BYTES+1]};
      l3_bytes  = window[ETH_HDR+2*TAG_BYTES+:L3_BYTES];
      l3_offset = OFFSET_W'(ETH_HDR + 2 * TAG_BYTES);
    end else if (tag_outer) begin
      eth_type  = {window[ETH_TYPE_AT+TAG_BYTES], window[ETH_TYPE_AT+TAG_BYTES+1]};
      l3_bytes  = window[ETH_HDR+TAG_BYTES+:L3_BYTES];
      l3_offset = OFFSET_W'(ETH_HDR + TAG_BYTES);
    end else begin
      eth_type  = {window[ETH_TYPE_AT], window[ETH_TYPE_AT+1]};
      l3_bytes  = window[ETH_HDR+:L3_BYTES];
      l3_offset = OFFSET_W'(ETH_HDR);
    end
  end

  logic                     s1_valid_q;
  logic      [   SEQ_W-1:0] s1_seq_q;
  logic                     s1_len_known_q;
  logic      [   LEN_W-1:0] s1_len_q;
  logic      [ AVAIL_W-1:0] s1_avail_q;
  logic      [        47:0] s1_eth_dst_q;
  logic      [        47:0] s1_eth_src_q;
  logic      [        15:0] s1_eth_type_q;
  logic                     s1_tagged_q;
  logic      [        11:0] s1_vlan_id_q;
  logic      [         2:0] s1_vlan_pcp_q;
  logic                     s1_ipv4_q;
  logic      [OFFSET_W-1:0] s1_l3_offset_q;
  l3_bytes_t                s1_l3_q;

  logic                     s1_len_known;
  logic      [   LEN_W-1:0] s1_len;

  always_comb begin
    s1_len_known = len_known_i;
    s1_len       = len_i;
    if (end_match(len_known_i, seq_i, end_valid_i, end_seq_i)) begin
      s1_len_known = 1'b1;
      s1_len       = end_len_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= start_i;
    end
  end

  // Only frames that end within the first two beats are short enough to cut a
  // header, so the bytes available are capped at two beats.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      s1_seq_q <= seq_i;
      s1_len_known_q <= s1_len_known;
      s1_len_q <= s1_len;
      s1_avail_q     <= (s1_len_known && (s1_len < LEN_W'(2 * BEAT_BYTES))) ?
                        AVAIL_W'(s1_len) : AVAIL_W'(2 * BEAT_BYTES);
      s1_eth_dst_q <= {<<8{window[ETH_DST_AT+:6]}};
      s1_eth_src_q <= {<<8{window[ETH_SRC_AT+:6]}};
      s1_eth_type_q <= eth_type;
      s1_tagged_q <= tag_outer;
      s1_vlan_id_q <= tag_outer ? outer_vlan_id : '0;
      s1_vlan_pcp_q <= tag_outer ? outer_vlan_pcp : '0;
      s1_ipv4_q <= (eth_type == TYPE_IPV4);
      s1_l3_offset_q <= l3_offset;
      s1_l3_q <= l3_bytes;
    end
  end

  // ===========================================================================
  // Stage 2: IPv4 header and transport word
  // ===========================================================================
  logic [         3:0] ip_version;
  logic [         3:0] ip_ihl;
  logic [OFFSET_W-1:0] ip_end;
  logic [OFFSET_W-1:0] l4_end;
  logic [        12:0] frag_offset;
  logic                more_frags;
  logic [         7:0] ip_proto;
  logic [        31:0] l4_word;
  logic [OFFSET_W-1:0] l4_bytes;

  always_comb begin
    l4_bytes = l4_size(ip_proto);
  end

  assign ip_version  = s1_l3_q[IP_VER_IHL_AT][7:4];
  assign ip_ihl      = s1_l3_q[IP_VER_IHL_AT][3:0];
  assign ip_end      = s1_l3_offset_q + OFFSET_W'({ip_ihl, 2'b00});
  assign more_frags  = s1_l3_q[IP_FRAG_AT][5];
  assign frag_offset = {s1_l3_q[IP_FRAG_AT][4:0], s1_l3_q[IP_FRAG_AT+1]};
  assign ip_proto    = s1_l3_q[IP_PROTO_AT];
  assign l4_end      = ip_end + l4_bytes;

  always_comb begin
    l4_word = '0;
    for (int unsigned ihl = IHL_MIN; ihl <= IHL_MAX; ihl++) begin
      if (ip_ihl == 4'(ihl)) begin
        l4_word = {<<8{s1_l3_q[4*ihl+:L4_BYTES]}};
      end
    end
  end

  logic                s2_valid_q;
  logic [   SEQ_W-1:0] s2_seq_q;
  logic                s2_len_known_q;
  logic [   LEN_W-1:0] s2_len_q;
  logic [ AVAIL_W-1:0] s2_avail_q;
  logic [        47:0] s2_eth_dst_q;
  logic [        47:0] s2_eth_src_q;
  logic [        15:0] s2_eth_type_q;
  logic                s2_tagged_q;
  logic [        11:0] s2_vlan_id_q;
  logic [         2:0] s2_vlan_pcp_q;
  logic                s2_ipv4_q;
  logic                s2_header_ok_q;
  logic [OFFSET_W-1:0] s2_ip_end_q;
  logic [OFFSET_W-1:0] s2_l4_end_q;
  logic [         5:0] s2_dscp_q;
  logic                s2_fragment_q;
  logic                s2_later_frag_q;
  logic [         7:0] s2_proto_q;
  logic                s2_ports_q;
  logic                s2_icmp_q;
  logic [        31:0] s2_ip_src_q;
  logic [        31:0] s2_ip_dst_q;
  logic [        31:0] s2_l4_word_q;

  logic                s2_len_known;
  logic [   LEN_W-1:0] s2_len;

  always_comb begin
    s2_len_known = s1_len_known_q;
    s2_len       = s1_len_q;
    if (end_match(s1_len_known_q, s1_seq_q, end_valid_i, end_seq_i)) begin
      s2_len_known = 1'b1;
      s2_len       = end_len_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_seq_q        <= s1_seq_q;
      s2_len_known_q  <= s2_len_known;
      s2_len_q        <= s2_len;
      s2_avail_q      <= s1_avail_q;
      s2_eth_dst_q    <= s1_eth_dst_q;
      s2_eth_src_q    <= s1_eth_src_q;
      s2_eth_type_q   <= s1_eth_type_q;
      s2_tagged_q     <= s1_tagged_q;
      s2_vlan_id_q    <= s1_vlan_id_q;
      s2_vlan_pcp_q   <= s1_vlan_pcp_q;
      s2_ipv4_q       <= s1_ipv4_q;
      s2_header_ok_q  <= (ip_version == IP_V4) && (ip_ihl >= 4'(IHL_MIN));
      s2_ip_end_q     <= ip_end;
      s2_l4_end_q     <= l4_end;
      s2_dscp_q       <= s1_l3_q[IP_TOS_AT][7:2];
      s2_fragment_q   <= more_frags || (frag_offset != '0);
      s2_later_frag_q <= (frag_offset != '0);
      s2_proto_q      <= ip_proto;
      s2_ports_q      <= (ip_proto == PROTO_TCP) || (ip_proto == PROTO_UDP);
      s2_icmp_q       <= (ip_proto == PROTO_ICMP);
      s2_ip_src_q     <= {<<8{s1_l3_q[IP_SRC_AT+:4]}};
      s2_ip_dst_q     <= {<<8{s1_l3_q[IP_DST_AT+:4]}};
      s2_l4_word_q    <= l4_word;
    end
  end

  // ===========================================================================
  // Stage 3: truncation, zeroing and key register
  // ===========================================================================
  // Written frames hold at least 60 bytes, so the Ethernet header, two tags
  // and the fixed IPv4 header (42 bytes at most) are always complete. Only
  // IPv4 options and the transport header can be cut.
  logic                     ip_cut;
  logic                     l4_cut;
  logic                     ip_valid;
  logic                     l4_wanted;
  logic                     l4_valid;
  logic                     malformed;
  logic                     s3_len_known;
  logic         [LEN_W-1:0] s3_len;
  inv_key_req_t             key_d;

  assign ip_cut    = s2_avail_q < AVAIL_W'(s2_ip_end_q);
  assign l4_cut    = s2_avail_q < AVAIL_W'(s2_l4_end_q);
  assign ip_valid  = s2_ipv4_q && s2_header_ok_q && !ip_cut;
  assign l4_wanted = ip_valid && !s2_later_frag_q && (s2_ports_q || s2_icmp_q);
  assign l4_valid  = l4_wanted && !l4_cut;
  assign malformed = s2_ipv4_q && (!s2_header_ok_q || ip_cut || (l4_wanted && l4_cut));

  always_comb begin
    s3_len_known = s2_len_known_q;
    s3_len       = s2_len_q;
    if (end_match(s2_len_known_q, s2_seq_q, end_valid_i, end_seq_i)) begin
      s3_len_known = 1'b1;
      s3_len       = end_len_i;
    end
  end

  always_comb begin
    key_d                            = '0;
    key_d.src                        = PORT;
    key_d.seq                        = s2_seq_q;
    key_d.meta                       = s3_len_known ? META_W'(s3_len) : '0;
    key_d.key.in_port                = 16'(PORT);
    key_d.key.eth_src                = s2_eth_src_q;
    key_d.key.eth_dst                = s2_eth_dst_q;
    key_d.key.eth_type               = s2_eth_type_q;
    key_d.key.vlan_id                = s2_vlan_id_q;
    key_d.key.vlan_pcp               = s2_vlan_pcp_q;
    key_d.key.flags.vlan_tagged      = s2_tagged_q;
    key_d.key.flags.header_malformed = malformed;

    if (ip_valid) begin
      key_d.key.ip_src            = {IPV4_MAPPED_PREFIX, s2_ip_src_q};
      key_d.key.ip_dst            = {IPV4_MAPPED_PREFIX, s2_ip_dst_q};
      key_d.key.ip_proto          = s2_proto_q;
      key_d.key.ip_tos            = s2_dscp_q;
      key_d.key.flags.ip_fragment = s2_fragment_q;
    end

    if (l4_valid) begin
      if (s2_icmp_q) begin
        key_d.key.l4_src = {8'h00, s2_l4_word_q[31:24]};
        key_d.key.l4_dst = {8'h00, s2_l4_word_q[23:16]};
      end else begin
        key_d.key.l4_src = s2_l4_word_q[31:16];
        key_d.key.l4_dst = s2_l4_word_q[15:0];
      end
    end
  end

  logic         key_valid_q;
  inv_key_req_t key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q <= 1'b0;
    end else begin
      key_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      key_q <= key_d;
    end
  end

  assign key_valid_o = key_valid_q;
  assign key_o       = key_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_KNOWN(start_known, start_i)
  `INV_ASSERT(avail_in_window, s1_valid_q |-> (32'(s1_avail_q) <= 2 * BEAT_BYTES))
  `INV_ASSERT(short_len_known, s1_valid_q && (32'(s1_avail_q) < 2 * BEAT_BYTES) |-> s1_len_known_q)

endmodule
