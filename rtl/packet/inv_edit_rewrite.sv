// =============================================================================
// inv_edit_rewrite.sv : header field rewrite and checksum update
// =============================================================================

`include "inv_assert.svh"

// Offsets here count 16-bit words from the start of the edited frame. Every
// rewritten field starts on an even byte, so no word straddles two beats.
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
  localparam int unsigned IP_TERMS = 6;
  localparam int unsigned WORD_W = 6;

  // checksum terms of the IPv4 header words
  localparam int unsigned T_TOS = 0;
  localparam int unsigned T_TTL = 1;
  localparam int unsigned T_SRC_HI = 2;
  localparam int unsigned T_SRC_LO = 3;
  localparam int unsigned T_DST_HI = 4;
  localparam int unsigned T_DST_LO = 5;

  // IPv4 header words from the start of the header
  localparam logic [4:0] W_TTL = 5'd4;
  localparam logic [4:0] W_CHECK = 5'd5;
  localparam logic [4:0] W_SRC_HI = 5'd6;
  localparam logic [4:0] W_SRC_LO = 5'd7;
  localparam logic [4:0] W_DST_HI = 5'd8;
  localparam logic [4:0] W_DST_LO = 5'd9;

  function automatic logic [TERM_W-1:0] term(input logic [15:0] old_word,
                                             input logic [15:0] new_word);
    return {1'b0, ~old_word} + {1'b0, new_word};
  endfunction

  // ===========================================================================
  // Stage 1: field offsets, old words and checksum terms
  // ===========================================================================
  typedef struct packed {
    pipe_beat_t                      beat;
    frame_tag_t                      tag;
    logic                            eth_dst_write;
    logic [47:0]                     eth_dst;
    logic                            eth_src_write;
    logic [47:0]                     eth_src;
    logic                            vlan_write;
    logic [15:0]                     vlan_tci;
    logic                            ip_write;
    logic                            ip_update;
    logic [4:0]                      ip_word;
    logic [15:0]                     tos_word;
    logic [15:0]                     ttl_word;
    logic [31:0]                     ip_src;
    logic [31:0]                     ip_dst;
    logic [IP_TERMS-1:0][TERM_W-1:0] ip_terms;
    logic [15:0]                     old_hc;
    logic                            src_port_write;
    logic [4:0]                      src_port_pos;
    logic [15:0]                     src_port;
    logic [TERM_W-1:0]               src_port_term;
    logic                            dst_port_write;
    logic [4:0]                      dst_port_pos;
    logic [15:0]                     dst_port;
    logic [TERM_W-1:0]               dst_port_term;
    logic                            check_write;
    logic [4:0]                      check_pos;
    logic [15:0]                     old_check;
    logic                            udp;
  } stage1_t;

  stage1_t              one_d;
  stage1_t              one_q;
  logic                 one_valid_q;

  logic                 first;
  logic                 pushing;
  logic                 popping;
  logic    [       1:0] tags_out;
  logic    [WORD_W-1:0] ip_word;
  logic    [WORD_W-1:0] l4_word;
  logic    [WORD_W-1:0] src_port_at;
  logic    [WORD_W-1:0] dst_port_at;
  logic    [WORD_W-1:0] check_at;
  logic                 src_port_here;
  logic                 dst_port_here;
  logic                 check_here;
  logic                 l4_update;
  logic    [      15:0] old_tos;
  logic    [      15:0] old_ttl;
  logic    [      15:0] src_hi;
  logic    [      15:0] src_lo;
  logic    [      15:0] dst_hi;
  logic    [      15:0] dst_lo;
  logic    [      15:0] old_src_port;
  logic    [      15:0] old_dst_port;

  assign first = (in_beat_i.index == 2'd0);
  assign pushing = (in_frame_i.op.vlan_op == VLAN_PUSH);
  assign popping = (in_frame_i.op.vlan_op == VLAN_POP) && (in_frame_i.info.tags != '0);
  assign tags_out = in_frame_i.info.tags + 2'(pushing) - 2'(popping);

  assign ip_word = 6'd7 + {3'd0, tags_out, 1'b0};
  assign l4_word = ip_word + {1'b0, in_frame_i.info.ihl, 1'b0};
  assign src_port_at = l4_word;
  assign dst_port_at = l4_word + 6'd1;
  assign check_at = l4_word + (in_frame_i.info.udp ? 6'd3 : 6'd8);

  // L4 words lie in the first or the second beat
  assign src_port_here = in_frame_i.info.l4 && (in_beat_i.index == {1'b0, src_port_at[5]});
  assign dst_port_here = in_frame_i.info.l4 && (in_beat_i.index == {1'b0, dst_port_at[5]});
  assign check_here = in_frame_i.info.l4 && (in_beat_i.index == {1'b0, check_at[5]});
  assign l4_update     = in_frame_i.op.set_ip_src || in_frame_i.op.set_ip_dst
                      || in_frame_i.op.set_l4_src || in_frame_i.op.set_l4_dst;

  assign old_tos = beat_word(in_beat_i.data, ip_word[4:0]);
  assign old_ttl = beat_word(in_beat_i.data, ip_word[4:0] + W_TTL);
  assign src_hi = beat_word(in_beat_i.data, ip_word[4:0] + W_SRC_HI);
  assign src_lo = beat_word(in_beat_i.data, ip_word[4:0] + W_SRC_LO);
  assign dst_hi = beat_word(in_beat_i.data, ip_word[4:0] + W_DST_HI);
  assign dst_lo = beat_word(in_beat_i.data, ip_word[4:0] + W_DST_LO);
  assign old_src_port = beat_word(in_beat_i.data, src_port_at[4:0]);
  assign old_dst_port = beat_word(in_beat_i.data, dst_port_at[4:0]);

  always_comb begin
    one_d = '0;
    one_d.beat = in_beat_i;
    one_d.tag = in_frame_i.tag;

    // MAC and VLAN
    one_d.eth_dst_write = first && in_frame_i.op.set_eth_dst;
    one_d.eth_dst = in_frame_i.op.eth_dst;
    one_d.eth_src_write = first && in_frame_i.op.set_eth_src;
    one_d.eth_src = in_frame_i.op.eth_src;
    one_d.vlan_write = first && (in_frame_i.op.vlan_op == VLAN_SET) && (in_frame_i.info.tags != '0);
    one_d.vlan_tci = in_frame_i.op.vlan_tci;

    // IPv4 header, first beat only
    one_d.ip_write = first && in_frame_i.info.ipv4;
    one_d.ip_update = one_d.ip_write
                   && (in_frame_i.op.set_dscp || in_frame_i.op.dec_ttl
                       || in_frame_i.op.set_ip_src || in_frame_i.op.set_ip_dst);
    one_d.ip_word = ip_word[4:0];
    one_d.tos_word = old_tos;
    if (in_frame_i.op.set_dscp) begin
      one_d.tos_word[7:2] = in_frame_i.op.dscp;
    end
    one_d.ttl_word = old_ttl;
    if (in_frame_i.op.dec_ttl) begin
      one_d.ttl_word[15:8] = old_ttl[15:8] - 8'd1;
    end
    one_d.ip_src             = in_frame_i.op.set_ip_src ? in_frame_i.op.ip_src : {src_hi, src_lo};
    one_d.ip_dst             = in_frame_i.op.set_ip_dst ? in_frame_i.op.ip_dst : {dst_hi, dst_lo};
    one_d.old_hc             = beat_word(in_beat_i.data, ip_word[4:0] + W_CHECK);

    one_d.ip_terms[T_TOS]    = term(old_tos, one_d.tos_word);
    one_d.ip_terms[T_TTL]    = term(old_ttl, one_d.ttl_word);
    one_d.ip_terms[T_SRC_HI] = term(src_hi, one_d.ip_src[31:16]);
    one_d.ip_terms[T_SRC_LO] = term(src_lo, one_d.ip_src[15:0]);
    one_d.ip_terms[T_DST_HI] = term(dst_hi, one_d.ip_dst[31:16]);
    one_d.ip_terms[T_DST_LO] = term(dst_lo, one_d.ip_dst[15:0]);

    // L4 ports and checksum
    one_d.src_port_write     = src_port_here && in_frame_i.op.set_l4_src;
    one_d.src_port_pos       = src_port_at[4:0];
    one_d.src_port           = in_frame_i.op.l4_src;
    if (src_port_here) begin
      one_d.src_port_term =
          term(old_src_port, one_d.src_port_write ? in_frame_i.op.l4_src : old_src_port);
    end
    one_d.dst_port_write = dst_port_here && in_frame_i.op.set_l4_dst;
    one_d.dst_port_pos   = dst_port_at[4:0];
    one_d.dst_port       = in_frame_i.op.l4_dst;
    if (dst_port_here) begin
      one_d.dst_port_term =
          term(old_dst_port, one_d.dst_port_write ? in_frame_i.op.l4_dst : old_dst_port);
    end
    one_d.check_pos = check_at[4:0];
    one_d.old_check = beat_word(in_beat_i.data, check_at[4:0]);
    one_d.udp = in_frame_i.info.udp;
    one_d.check_write = check_here && l4_update && !(in_frame_i.info.udp && (one_d.old_check == '0));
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
  // A frame's L4 sum carries over from its first beat to its second, where
  // the ports or the checksum may lie.
  typedef struct packed {
    pipe_beat_t       beat;
    frame_tag_t       tag;
    logic             ip_update;
    logic [4:0]       ip_word;
    logic [SUM_W-1:0] ip_sum;
    logic             check_write;
    logic             udp;
    logic [4:0]       check_pos;
    logic [SUM_W-1:0] l4_sum;
  } stage2_t;

  stage2_t              two_d;
  stage2_t              two_q;
  logic                 two_valid_q;
  logic    [ SUM_W-1:0] l4_acc_q;
  logic    [ SUM_W-1:0] l4_acc;
  logic    [ SUM_W-1:0] l4_start;
  logic    [ SUM_W-1:0] ip_sum;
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
    if (one_q.ip_write) begin
      data = put_word(data, one_q.ip_word, one_q.tos_word);
      data = put_word(data, one_q.ip_word + W_TTL, one_q.ttl_word);
      data = put_word(data, one_q.ip_word + W_SRC_HI, one_q.ip_src[31:16]);
      data = put_word(data, one_q.ip_word + W_SRC_LO, one_q.ip_src[15:0]);
      data = put_word(data, one_q.ip_word + W_DST_HI, one_q.ip_dst[31:16]);
      data = put_word(data, one_q.ip_word + W_DST_LO, one_q.ip_dst[15:0]);
    end
    if (one_q.src_port_write) begin
      data = put_word(data, one_q.src_port_pos, one_q.src_port);
    end
    if (one_q.dst_port_write) begin
      data = put_word(data, one_q.dst_port_pos, one_q.dst_port);
    end
  end

  always_comb begin
    ip_sum = {5'd0, ~one_q.old_hc};
    for (int unsigned index = 0; index < IP_TERMS; index++) begin
      ip_sum = ip_sum + SUM_W'(one_q.ip_terms[index]);
    end
    l4_start = SUM_W'(one_q.ip_terms[T_SRC_HI]) + SUM_W'(one_q.ip_terms[T_SRC_LO])
             + SUM_W'(one_q.ip_terms[T_DST_HI]) + SUM_W'(one_q.ip_terms[T_DST_LO]);
    l4_acc   = ((one_q.beat.index == 2'd0) ? l4_start : l4_acc_q)
             + SUM_W'(one_q.src_port_term) + SUM_W'(one_q.dst_port_term);
  end

  always_comb begin
    two_d             = '0;
    two_d.beat        = one_q.beat;
    two_d.beat.data   = data;
    two_d.tag         = one_q.tag;
    two_d.ip_update   = one_q.ip_update;
    two_d.ip_word     = one_q.ip_word;
    two_d.ip_sum      = ip_sum;
    two_d.check_write = one_q.check_write;
    two_d.udp         = one_q.udp;
    two_d.check_pos   = one_q.check_pos;
    two_d.l4_sum      = {5'd0, ~one_q.old_check} + l4_acc;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      two_valid_q <= 1'b0;
      two_q       <= '0;
      l4_acc_q    <= '0;
    end else begin
      two_valid_q <= one_valid_q;
      if (one_valid_q) begin
        two_q    <= two_d;
        l4_acc_q <= l4_acc;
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
    if (two_q.ip_update) begin
      three_d.data = put_word(three_d.data, two_q.ip_word + W_CHECK, ip_check);
    end
    if (two_q.check_write) begin
      three_d.data = put_word(three_d.data, two_q.check_pos, l4_check);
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
  `INV_ASSERT(ip_header_complete,
              in_valid_i && in_frame_i.info.ipv4 |-> (in_frame_i.info.ihl >= 4'd5))

endmodule
