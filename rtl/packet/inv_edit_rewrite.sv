// =============================================================================
// inv_edit_rewrite.sv : header field rewrite and checksum update
// =============================================================================

`include "inv_assert.svh"

// Offsets here count 16-bit words from the start of the edited frame. Every
// rewritten field starts on an even byte, so no word straddles two beats.
// The checksum terms come from the old field values in the frame record,
// so a checksum never waits for a later beat.
module inv_edit_rewrite
  import inv_pkg::*;
  import inv_edit_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        in_valid_i,
    input  pipe_beat_t  in_beat_i,
    input  frame_edit_t in_frame_i,
    output logic        out_valid_o,
    output pipe_beat_t  out_beat_o,
    output frame_tag_t  out_tag_o
);

  localparam int unsigned TERM_W = 17;
  localparam int unsigned PAIR_W = 18;
  localparam int unsigned POS_W = inv_parse_pkg::WORD_OFFSET_W;
  localparam int unsigned SLOT_W = 5;

  // words from the start of the IP header
  localparam logic [POS_W-1:0] V4_TTL = POS_W'(4);
  localparam logic [POS_W-1:0] V6_HOP = POS_W'(3);
  localparam logic [POS_W-1:0] V4_CHECK = POS_W'(5);
  localparam logic [POS_W-1:0] V4_SRC = POS_W'(6);
  localparam logic [POS_W-1:0] V4_DST = POS_W'(8);
  localparam logic [POS_W-1:0] NEXT_WORD = POS_W'(1);

  // words from the start of the ports header
  localparam logic [POS_W-1:0] UDP_CHECK = POS_W'(3);
  localparam logic [POS_W-1:0] TCP_CHECK = POS_W'(8);

  // term of an unchanged word, and of a TTL of 2 or more decremented
  localparam logic [TERM_W-1:0] TERM_SAME = 17'h0FFFF;
  localparam logic [TERM_W-1:0] TERM_TTL = 17'h0FEFF;

  function automatic logic [TERM_W-1:0] term(input logic [15:0] old_word,
                                             input logic [15:0] new_word);
    return {1'b0, ~old_word} + {1'b0, new_word};
  endfunction

  function automatic logic [PAIR_W-1:0] pair(input logic [TERM_W-1:0] left,
                                             input logic [TERM_W-1:0] right);
    return {1'b0, left} + {1'b0, right};
  endfunction

  // ===========================================================================
  // Stage 1: field positions, old words and checksum terms
  // ===========================================================================
  typedef struct packed {
    logic              write;
    logic [SLOT_W-1:0] slot;
    logic [15:0]       value;
  } word_write_t;

  // rewritten words, one write each
  localparam int unsigned F_TOS = 0;
  localparam int unsigned F_TTL = 1;
  localparam int unsigned F_SRC_HI = 2;
  localparam int unsigned F_SRC_LO = 3;
  localparam int unsigned F_DST_HI = 4;
  localparam int unsigned F_DST_LO = 5;
  localparam int unsigned F_L4_SRC = 6;
  localparam int unsigned F_L4_DST = 7;
  localparam int unsigned FIELDS = 8;

  typedef struct packed {
    pipe_beat_t               beat;
    frame_tag_t               tag;
    logic                     eth_dst_write;
    logic [47:0]              eth_dst;
    logic                     eth_src_write;
    logic [47:0]              eth_src;
    logic                     vlan_write;
    logic [15:0]              vlan_tci;
    word_write_t [FIELDS-1:0] fields;
    logic                     ip_check_write;
    logic [SLOT_W-1:0]        ip_check_slot;
    logic [15:0]              old_ip_check;
    logic                     l4_check_write;
    logic [SLOT_W-1:0]        l4_check_slot;
    logic [15:0]              old_l4_check;
    logic                     udp;
    logic [PAIR_W-1:0]        tos_ttl_pair;
    logic [PAIR_W-1:0]        src_pair;
    logic [PAIR_W-1:0]        dst_pair;
    logic [PAIR_W-1:0]        port_pair;
  } stage1_t;

  stage1_t                   one_d;
  stage1_t                   one_q;
  logic                      one_valid_q;

  header_info_t              info;
  edit_op_t                  op;
  old_fields_t               old;
  logic                      first;
  logic         [ POS_W-1:0] at            [FIELDS];
  logic         [ POS_W-1:0] ip_check_at;
  logic         [ POS_W-1:0] l4_check_at;
  logic         [FIELDS-1:0] wanted;
  logic                      ip_update;
  logic                      l4_update;
  logic         [      15:0] old_tos;
  logic         [      15:0] old_ttl;
  logic         [      15:0] new_tos;
  logic         [      15:0] new_ttl;
  logic         [      15:0] new_src_hi;
  logic         [      15:0] new_src_lo;
  logic         [      15:0] new_dst_hi;
  logic         [      15:0] new_dst_lo;
  logic         [      15:0] new_l4_src;
  logic         [      15:0] new_l4_dst;
  logic         [      15:0] old_dscp_word;
  logic         [      15:0] new_dscp_word;

  assign info = in_frame_i.info;
  assign op = in_frame_i.op;
  assign old = in_frame_i.old;
  assign first = (in_beat_i.index == 2'd0);

  // positions in the edited frame
  assign at[F_TOS] = info.ip_word;
  assign at[F_TTL] = info.ip_word + (info.ipv6 ? V6_HOP : V4_TTL);
  assign at[F_SRC_HI] = info.ip_word + V4_SRC;
  assign at[F_SRC_LO] = info.ip_word + V4_SRC + NEXT_WORD;
  assign at[F_DST_HI] = info.ip_word + V4_DST;
  assign at[F_DST_LO] = info.ip_word + V4_DST + NEXT_WORD;
  assign at[F_L4_SRC] = info.l4_word;
  assign at[F_L4_DST] = info.l4_word + NEXT_WORD;
  assign ip_check_at = info.ip_word + V4_CHECK;
  assign l4_check_at = info.l4_word + (info.udp ? UDP_CHECK : TCP_CHECK);

  // The disposition has kept only the edits whose header is present.
  assign wanted[F_TOS] = op.set_dscp;
  assign wanted[F_TTL] = op.dec_ttl;
  assign wanted[F_SRC_HI] = op.set_ip_src;
  assign wanted[F_SRC_LO] = op.set_ip_src;
  assign wanted[F_DST_HI] = op.set_ip_dst;
  assign wanted[F_DST_LO] = op.set_ip_dst;
  assign wanted[F_L4_SRC] = op.set_l4_src;
  assign wanted[F_L4_DST] = op.set_l4_dst;
  assign ip_update = info.ipv4 && (op.set_dscp || op.dec_ttl || op.set_ip_src || op.set_ip_dst);
  assign l4_update = info.l4 && (op.set_ip_src || op.set_ip_dst || op.set_l4_src || op.set_l4_dst);

  logic beyond_reach;

  always_comb begin
    beyond_reach = (ip_update && (ip_check_at[POS_W-1:SLOT_W] == 2'd3))
                || (l4_update && (l4_check_at[POS_W-1:SLOT_W] == 2'd3));
    for (int unsigned field = 0; field < FIELDS; field++) begin
      beyond_reach = beyond_reach || (wanted[field] && (at[field][POS_W-1:SLOT_W] == 2'd3));
    end
  end

  // read-modify-write fields
  assign old_tos = beat_word(in_beat_i.data, at[F_TOS][SLOT_W-1:0]);
  assign old_ttl = beat_word(in_beat_i.data, at[F_TTL][SLOT_W-1:0]);

  always_comb begin
    new_tos = old_tos;
    new_ttl = old_ttl;
    if (info.ipv6) begin
      new_tos[11:6] = op.dscp;
      new_ttl[7:0]  = old_ttl[7:0] - 8'd1;
    end else begin
      new_tos[7:2]  = op.dscp;
      new_ttl[15:8] = old_ttl[15:8] - 8'd1;
    end
  end

  assign new_src_hi    = op.set_ip_src ? op.ip_src[31:16] : old.ip_src[31:16];
  assign new_src_lo    = op.set_ip_src ? op.ip_src[15:0] : old.ip_src[15:0];
  assign new_dst_hi    = op.set_ip_dst ? op.ip_dst[31:16] : old.ip_dst[31:16];
  assign new_dst_lo    = op.set_ip_dst ? op.ip_dst[15:0] : old.ip_dst[15:0];
  assign new_l4_src    = op.set_l4_src ? op.l4_src : old.l4_src;
  assign new_l4_dst    = op.set_l4_dst ? op.l4_dst : old.l4_dst;

  // Only the DSCP bits of the TOS word change, so the word is taken with
  // the other bits zero. The difference, and so the term, is the same.
  assign old_dscp_word = {8'h00, old.dscp, 2'b00};
  assign new_dscp_word = {8'h00, op.set_dscp ? op.dscp : old.dscp, 2'b00};

  always_comb begin
    one_d               = '0;
    one_d.beat          = in_beat_i;
    one_d.tag           = in_frame_i.tag;

    // MAC and VLAN
    one_d.eth_dst_write = first && op.set_eth_dst;
    one_d.eth_dst       = op.eth_dst;
    one_d.eth_src_write = first && op.set_eth_src;
    one_d.eth_src       = op.eth_src;
    one_d.vlan_write    = first && (op.vlan_op == VLAN_SET) && (info.tags != '0);
    one_d.vlan_tci      = op.vlan_tci;

    // IP and L4 fields of this beat
    for (int unsigned field = 0; field < FIELDS; field++) begin
      one_d.fields[field].write = wanted[field] && (at[field][POS_W-1:SLOT_W] == in_beat_i.index);
      one_d.fields[field].slot  = at[field][SLOT_W-1:0];
    end
    one_d.fields[F_TOS].value = new_tos;
    one_d.fields[F_TTL].value = new_ttl;
    one_d.fields[F_SRC_HI].value = new_src_hi;
    one_d.fields[F_SRC_LO].value = new_src_lo;
    one_d.fields[F_DST_HI].value = new_dst_hi;
    one_d.fields[F_DST_LO].value = new_dst_lo;
    one_d.fields[F_L4_SRC].value = new_l4_src;
    one_d.fields[F_L4_DST].value = new_l4_dst;

    // checksums of this beat
    one_d.ip_check_write = ip_update && (ip_check_at[POS_W-1:SLOT_W] == in_beat_i.index);
    one_d.ip_check_slot = ip_check_at[SLOT_W-1:0];
    one_d.old_ip_check = beat_word(in_beat_i.data, ip_check_at[SLOT_W-1:0]);
    one_d.l4_check_slot = l4_check_at[SLOT_W-1:0];
    one_d.old_l4_check = beat_word(in_beat_i.data, l4_check_at[SLOT_W-1:0]);
    one_d.udp = info.udp;
    // over IPv4 a UDP checksum of zero means none and stays zero
    one_d.l4_check_write = l4_update && (l4_check_at[POS_W-1:SLOT_W] == in_beat_i.index)
                        && !(info.udp && info.ipv4 && (one_d.old_l4_check == '0));

    // checksum terms in pairs
    one_d.tos_ttl_pair =
        pair(term(old_dscp_word, new_dscp_word), op.dec_ttl ? TERM_TTL : TERM_SAME);
    one_d.src_pair = pair(term(old.ip_src[31:16], new_src_hi), term(old.ip_src[15:0], new_src_lo));
    one_d.dst_pair = pair(term(old.ip_dst[31:16], new_dst_hi), term(old.ip_dst[15:0], new_dst_lo));
    one_d.port_pair = pair(term(old.l4_src, new_l4_src), term(old.l4_dst, new_l4_dst));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      one_valid_q <= 1'b0;
      one_q       <= '0;
    end else begin
      one_valid_q <= in_valid_i;
      if (in_valid_i) begin
        one_q <= one_d;
      end
    end
  end

  // ===========================================================================
  // Stage 2: field writes and checksum sums
  // ===========================================================================
  typedef struct packed {
    pipe_beat_t        beat;
    frame_tag_t        tag;
    logic              ip_check_write;
    logic [SLOT_W-1:0] ip_check_slot;
    logic [SUM_W-1:0]  ip_sum;
    logic              l4_check_write;
    logic [SLOT_W-1:0] l4_check_slot;
    logic              udp;
    logic [SUM_W-1:0]  l4_sum;
  } stage2_t;

  stage2_t              two_d;
  stage2_t              two_q;
  logic                 two_valid_q;
  logic    [BEAT_W-1:0] data;

  always_comb begin
    data = one_q.beat.data;
    if (one_q.eth_dst_write) begin
      data = put_word(data, 5'd0, one_q.eth_dst[47:32]);
      data = put_word(data, 5'd1, one_q.eth_dst[31:16]);
      data = put_word(data, 5'd2, one_q.eth_dst[15:0]);
    end
    if (one_q.eth_src_write) begin
      data = put_word(data, 5'd3, one_q.eth_src[47:32]);
      data = put_word(data, 5'd4, one_q.eth_src[31:16]);
      data = put_word(data, 5'd5, one_q.eth_src[15:0]);
    end
    if (one_q.vlan_write) begin
      data = put_word(data, 5'd7, one_q.vlan_tci);
    end
    for (int unsigned field = 0; field < FIELDS; field++) begin
      if (one_q.fields[field].write) begin
        data = put_word(data, one_q.fields[field].slot, one_q.fields[field].value);
      end
    end
  end

  always_comb begin
    two_d = '0;
    two_d.beat = one_q.beat;
    two_d.beat.data = data;
    two_d.tag = one_q.tag;
    two_d.ip_check_write = one_q.ip_check_write;
    two_d.ip_check_slot = one_q.ip_check_slot;
    two_d.ip_sum         = ({{(SUM_W - 16) {1'b0}}, ~one_q.old_ip_check} + SUM_W'(one_q.tos_ttl_pair))
                         + (SUM_W'(one_q.src_pair) + SUM_W'(one_q.dst_pair));
    two_d.l4_check_write = one_q.l4_check_write;
    two_d.l4_check_slot = one_q.l4_check_slot;
    two_d.udp = one_q.udp;
    two_d.l4_sum         = ({{(SUM_W - 16) {1'b0}}, ~one_q.old_l4_check} + SUM_W'(one_q.port_pair))
                         + (SUM_W'(one_q.src_pair) + SUM_W'(one_q.dst_pair));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      two_valid_q <= 1'b0;
      two_q       <= '0;
    end else begin
      two_valid_q <= one_valid_q;
      if (one_valid_q) begin
        two_q <= two_d;
      end
    end
  end

  // ===========================================================================
  // Stage 3: checksums
  // ===========================================================================
  logic              three_valid_q;
  pipe_beat_t        three_beat_q;
  frame_tag_t        three_tag_q;
  pipe_beat_t        three_d;
  logic       [15:0] ip_check;
  logic       [15:0] l4_check;

  assign ip_check = ~fold_sum(two_q.ip_sum);

  // a computed UDP checksum of zero is sent as all ones
  always_comb begin
    l4_check = ~fold_sum(two_q.l4_sum);
    if (two_q.udp && (l4_check == '0)) begin
      l4_check = 16'hFFFF;
    end
  end

  always_comb begin
    three_d = two_q.beat;
    if (two_q.ip_check_write) begin
      three_d.data = put_word(three_d.data, two_q.ip_check_slot, ip_check);
    end
    if (two_q.l4_check_write) begin
      three_d.data = put_word(three_d.data, two_q.l4_check_slot, l4_check);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      three_valid_q <= 1'b0;
      three_beat_q  <= '0;
      three_tag_q   <= '0;
    end else begin
      three_valid_q <= two_valid_q;
      if (two_valid_q) begin
        three_beat_q <= three_d;
        three_tag_q  <= two_q.tag;
      end
    end
  end

  assign out_valid_o = three_valid_q;
  assign out_beat_o  = three_beat_q;
  assign out_tag_o   = three_tag_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `INV_ASSERT_NEVER(ip_edit_without_header,
                    in_valid_i && (op.set_dscp || op.dec_ttl) && !info.ipv4 && !info.ipv6)
  `INV_ASSERT_NEVER(address_edit_off_ipv4,
                    in_valid_i && (op.set_ip_src || op.set_ip_dst) && !info.ipv4)
  `INV_ASSERT_NEVER(port_edit_without_header,
                    in_valid_i && (op.set_l4_src || op.set_l4_dst) && !info.l4)
  // the reach check keeps every write within the first three beats
  `INV_ASSERT_NEVER(write_past_reach, in_valid_i && first && beyond_reach)

endmodule
