// =============================================================================
// inv_edit_disp.sv : frame disposition at the delay-line head
// =============================================================================

`include "inv_assert.svh"

module inv_edit_disp
  import inv_pkg::*;
  import inv_parse_pkg::*;
  import inv_edit_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            miss_to_queue_i,
    input  logic          [    QUEUE_W-1:0] miss_queue_i,
    // results of this port; source and priority are not used, and the
    // metadata carries the parse summary
    input  logic                            res_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  inv_result_t                     res_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // delay-line head
    input  logic                            due_i,
    input  logic          [      SEQ_W-1:0] start_seq_i,
    input  logic                            end_valid_i,
    input  frame_end_t                      end_i,
    output logic                            end_pop_o,
    // room downstream
    input  logic                            room_plain_i,
    input  logic                            room_push_i,
    input  logic          [OUT_LEVEL_W-1:0] out_free_i,
    // admitted frame, and where the current frame's beats go
    output logic                            frame_valid_o,
    output frame_edit_t                     frame_o,
    output logic                            pass_o,
    output logic                            capture_o,
    // exception records
    output logic                            record_valid_o,
    output record_head_t                    record_o,
    output logic                            record_ready_o,
    output logic          [      LEN_W-1:0] record_length_o,
    output logic                            resolve_valid_o,
    output logic                            resolve_send_o,
    output logic          [      LEN_W-1:0] resolve_length_o,
    // frame ops
    output logic                            fop_valid_o,
    output inv_fop_t                        fop_o,
    input  logic                            fop_full_i,
    output logic                            shed_o,
    output inv_port_cnt_t                   cnt_o
);

  // ===========================================================================
  // Headers and edit checks of a result
  // ===========================================================================
  localparam int unsigned POS_W = 8;
  localparam logic [POS_W-1:0] LAST_WORD = POS_W'(REACH_WORD);

  // Word offsets of the IPv4 fields from the header start, of the IPv6 hop
  // limit and of the L4 checksums from the ports header start
  localparam logic [POS_W-1:0] V4_CHECK = 8'd5;
  localparam logic [POS_W-1:0] V4_SRC_LAST = 8'd7;
  localparam logic [POS_W-1:0] V4_DST_LAST = 8'd9;
  localparam logic [POS_W-1:0] V6_HOP = 8'd3;
  localparam logic [POS_W-1:0] UDP_CHECK = 8'd3;
  localparam logic [POS_W-1:0] TCP_CHECK = 8'd8;
  localparam logic [WORD_OFFSET_W-1:0] TAG_WORDS = WORD_OFFSET_W'(2);

  // Only the edit flags of the action are read, and the tunnel flag is
  // taken from the key.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic result_facts_t decide(input inv_result_t res);
    result_facts_t                       facts;
    inv_parse_info_t                     parse;
    inv_action_t                         act;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                                ipv6;
    logic                                ip_edit;
    logic                                l4_check_edit;
    logic            [        POS_W-1:0] ip_at;
    logic            [        POS_W-1:0] check_at;
    logic            [WORD_OFFSET_W-1:0] shift;

    parse = inv_parse_info_t'(res.meta[$bits(inv_parse_info_t)-1:0]);
    act = res.action;

    // IP and L4 headers
    facts.ip        = ((parse.ip_kind == IP_V4) || (parse.ip_kind == IP_V6))
                   && !res.key.flags.header_malformed;
    facts.info.ipv4 = facts.ip && (parse.ip_kind == IP_V4);
    ipv6 = facts.ip && (parse.ip_kind == IP_V6);
    facts.info.ipv6 = ipv6;
    facts.info.l4 = facts.ip && ((parse.l4_kind == L4_TCP) || (parse.l4_kind == L4_UDP));
    facts.info.udp = (parse.l4_kind == L4_UDP);
    facts.info.tags = parse.outer_tags;

    // offsets in the edited frame
    if (act.vlan_op == VLAN_PUSH) begin
      shift = TAG_WORDS;
    end else if ((act.vlan_op == VLAN_POP) && (parse.outer_tags != '0)) begin
      shift = -TAG_WORDS;
    end else begin
      shift = '0;
    end
    facts.info.ip_word = parse.ip_offset + shift;
    facts.info.l4_word = parse.l4_offset + shift;

    // disposition checks
    ip_edit = act.set_ip_src || act.set_ip_dst || act.set_dscp || act.dec_ttl;
    facts.tunnel_edit = res.key.flags.tunnel && (ip_edit || act.set_l4_src || act.set_l4_dst);
    facts.ttl_expired = act.dec_ttl && facts.ip && parse.ttl_low;

    // last word written by each edit that applies
    ip_at = POS_W'(parse.ip_offset);
    check_at = POS_W'(parse.l4_offset) + (facts.info.udp ? UDP_CHECK : TCP_CHECK);
    l4_check_edit     = facts.info.l4
                     && (act.set_l4_src || act.set_l4_dst
                         || (facts.info.ipv4 && (act.set_ip_src || act.set_ip_dst)));
    facts.past_reach  = (facts.info.ipv4 && (act.set_dscp || act.dec_ttl)
                         && (ip_at + V4_CHECK > LAST_WORD))
                     || (facts.info.ipv4 && act.set_ip_src && (ip_at + V4_SRC_LAST > LAST_WORD))
                     || (facts.info.ipv4 && act.set_ip_dst && (ip_at + V4_DST_LAST > LAST_WORD))
                     || (ipv6 && act.set_dscp && (ip_at > LAST_WORD))
                     || (ipv6 && act.dec_ttl && (ip_at + V6_HOP > LAST_WORD))
                     || (l4_check_edit && (check_at > LAST_WORD));
    return facts;
  endfunction

  // ===========================================================================
  // Result FIFO
  // ===========================================================================
  result_word_t                              res_word;
  result_word_t                              head;
  logic                                      head_valid;
  logic                                      res_full;
  logic                                      res_pop;
  logic         [$clog2(RESULT_DEPTH + 3):0] res_count;

  assign res_word.seq     = res_i.seq;
  assign res_word.hit     = res_i.hit;
  assign res_word.rule_id = res_i.rule_id;
  assign res_word.facts   = decide(res_i);
  assign res_word.action  = res_i.action;
  assign res_word.key     = res_i.key;

  inv_fifo #(
      .DEPTH(RESULT_DEPTH),
      .WIDTH($bits(result_word_t))
  ) u_results (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (res_valid_i),
      .wdata_i(res_word),
      .full_o (res_full),
      .pop_i  (res_pop),
      .valid_o(head_valid),
      .rdata_o(head),
      .count_o(res_count)
  );

  // ===========================================================================
  // Frame-op queue
  // ===========================================================================
  localparam int unsigned FOP_CNT_W = $clog2(FOP_DEPTH + 3) + 1;

  logic                     fop_push;
  inv_fop_t                 fop_word;
  logic                     fop_queue_full;
  logic                     fop_queue_valid;
  logic     [FOP_CNT_W-1:0] fop_count;
  logic                     fop_send;

  assign fop_send    = fop_queue_valid && !fop_full_i;
  assign fop_valid_o = fop_send;

  inv_fifo #(
      .DEPTH(FOP_DEPTH),
      .WIDTH($bits(inv_fop_t))
  ) u_fops (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fop_push),
      .wdata_i(fop_word),
      .full_o (fop_queue_full),
      .pop_i  (fop_send),
      .valid_o(fop_queue_valid),
      .rdata_o(fop_o),
      .count_o(fop_count)
  );

  // ===========================================================================
  // Classification of the frame at the head
  // ===========================================================================
  logic            [    SEQ_W-1:0] expect_q;
  logic                            expect_valid_q;
  logic                            seq_match;
  logic                            stale;
  logic                            cut_through;
  logic                            in_drop;
  logic                            push_op;
  logic                            owed_high;
  logic                            fop_room;
  logic                            late;
  logic                            classify;
  logic                            to_host;
  logic                            tunnel_edit;
  logic                            past_reach;
  logic                            edit_host;
  logic                            forward;
  logic                            drop_miss;
  logic                            drop_action;
  logic                            drop_ttl;
  logic            [  BEATS_W-1:0] need;
  logic                            fits;
  logic                            admit;
  logic                            out_full;
  logic                            has_record;
  inv_exc_reason_e                 reason;
  logic            [RULE_ID_W-1:0] rule_id;

  assign seq_match   = head_valid && (head.seq == start_seq_i);
  assign stale       = head_valid && expect_valid_q && seq_older(head.seq, expect_q);
  assign cut_through = end_valid_i;
  assign in_drop     = cut_through && end_i.drop;
  assign push_op     = head.hit && (head.action.vlan_op == VLAN_PUSH);
  assign fop_room    = !fop_queue_full && !owed_high;
  assign late        = !seq_match || !fop_room || !(push_op ? room_push_i : room_plain_i);
  assign classify    = due_i && !in_drop && !late;
  assign to_host     = (head.action.kind == ACT_TO_HOST);

  // A fate is decoded only for a classified frame, because the head of the
  // result FIFO belongs to another frame, or to none, when the frame is
  // late. Kind 3 is reserved and handled as DROP, so an unknown action never
  // delivers a frame.
  always_comb begin
    drop_miss   = 1'b0;
    drop_action = 1'b0;
    tunnel_edit = 1'b0;
    drop_ttl    = 1'b0;
    past_reach  = 1'b0;
    forward     = 1'b0;
    if (classify) begin
      if (!head.hit) begin
        drop_miss = !miss_to_queue_i;
        forward   = miss_to_queue_i;
      end else if ((head.action.kind != ACT_FORWARD) && !to_host) begin
        drop_action = 1'b1;
      end else if (head.facts.tunnel_edit) begin
        tunnel_edit = 1'b1;
      end else if (head.facts.ttl_expired) begin
        drop_ttl = 1'b1;
      end else if (head.facts.past_reach) begin
        past_reach = 1'b1;
      end else begin
        forward = 1'b1;
      end
    end
  end

  assign edit_host  = tunnel_edit || past_reach;

  assign need       = cut_through ? end_i.beats + BEATS_W'(push_op) : BEATS_W'(SF_RESERVE);
  assign fits       = (OUT_LEVEL_W'(need) <= out_free_i);
  assign admit      = forward && fits;
  assign out_full   = forward && !fits;
  assign has_record = classify && (!head.hit || drop_ttl || edit_host || to_host);

  always_comb begin
    if (!head.hit) begin
      reason = EXC_MISS;
    end else if (tunnel_edit) begin
      reason = EXC_TUNNEL_EDIT;
    end else if (drop_ttl) begin
      reason = EXC_TTL;
    end else if (past_reach) begin
      reason = EXC_REACH;
    end else begin
      reason = EXC_TO_HOST;
    end
  end
  assign rule_id = head.hit ? head.rule_id : '0;

  // ===========================================================================
  // Store-and-forward frame awaiting its last beat
  // ===========================================================================
  logic                 sf_open_q;
  logic                 sf_classified_q;
  logic                 sf_hit_q;
  logic [RULE_ID_W-1:0] sf_rule_q;
  logic                 sf_record_q;
  logic                 sf_drop_miss_q;
  logic                 sf_drop_action_q;
  logic                 sf_drop_ttl_q;
  logic                 sf_edit_host_q;
  logic                 sf_out_full_q;
  logic                 resolve;

  assign resolve   = sf_open_q && end_valid_i;
  assign end_pop_o = (due_i && cut_through) || resolve;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sf_open_q        <= 1'b0;
      sf_classified_q  <= 1'b0;
      sf_hit_q         <= 1'b0;
      sf_rule_q        <= '0;
      sf_record_q      <= 1'b0;
      sf_drop_miss_q   <= 1'b0;
      sf_drop_action_q <= 1'b0;
      sf_drop_ttl_q    <= 1'b0;
      sf_edit_host_q   <= 1'b0;
      sf_out_full_q    <= 1'b0;
    end else if (due_i && !cut_through) begin
      sf_open_q        <= 1'b1;
      sf_classified_q  <= classify;
      sf_hit_q         <= head.hit;
      sf_rule_q        <= rule_id;
      sf_record_q      <= has_record;
      sf_drop_miss_q   <= drop_miss;
      sf_drop_action_q <= drop_action;
      sf_drop_ttl_q    <= drop_ttl;
      sf_edit_host_q   <= edit_host;
      sf_out_full_q    <= out_full;
    end else if (resolve) begin
      sf_open_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Results and frame ops
  // ===========================================================================
  // A result leaves the FIFO when its frame is due or once it is stale, so
  // the FIFO drains as fast as results come whatever the op queue does.
  // Every result still owes exactly one op, because the lookup retires its
  // keys by ops. A result whose frame is not classified owes a discard op,
  // which is only counted here and sent in a cycle when the queue has a
  // free slot. One op enters the queue per cycle, and the last-beat op of an
  // open store-and-forward frame keeps one slot reserved.
  logic              due_pop;
  logic              stale_pop;
  logic              due_fop;
  logic              resolve_fop;
  logic              owed_up;
  logic              owed_send;
  logic [OWED_W-1:0] owed_q;

  assign due_pop = due_i && seq_match;
  assign stale_pop = !due_pop && stale;
  assign res_pop = due_pop || stale_pop;
  assign due_fop = due_i && classify && cut_through;
  assign resolve_fop = resolve && sf_classified_q;
  assign owed_up = (due_pop && !classify) || stale_pop;
  assign owed_send   = (owed_q != '0) && !(due_i && classify) && !resolve_fop
                    && (32'(fop_count) + 32'(sf_open_q) < FOP_DEPTH);
  assign fop_push = due_fop || resolve_fop || owed_send;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OWED_W'(owed_up) - OWED_W'(owed_send);
    end
  end

  // Past the limit, frames are dropped as late so that the owed ops get the
  // queue slots. The key arbiter also stops issuing this port's keys, so
  // only the results already in flight add to the count, whatever rate the
  // statistics unit takes ops at.
  assign owed_high = (32'(owed_q) >= OWED_LIMIT);
  assign shed_o    = owed_high;

  always_comb begin
    fop_word = '0;
    if (resolve_fop) begin
      fop_word.kind    = end_i.drop ? FOP_DISCARD : (sf_hit_q ? FOP_HIT : FOP_MISS);
      fop_word.rule_id = end_i.drop ? '0 : sf_rule_q;
      fop_word.bytes   = end_i.drop ? '0 : end_i.bytes;
    end else if (due_fop) begin
      fop_word.kind    = head.hit ? FOP_HIT : FOP_MISS;
      fop_word.rule_id = rule_id;
      fop_word.bytes   = end_i.bytes;
    end else begin
      fop_word.kind = FOP_DISCARD;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q       <= '0;
      expect_valid_q <= 1'b0;
    end else if (due_i) begin
      expect_q       <= start_seq_i + 1'b1;
      expect_valid_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Admitted frame
  // ===========================================================================
  // IP and L4 edits are passed on only where their header is present
  always_comb begin
    frame_o = '0;
    if (head.hit) begin
      frame_o.op.vlan_op     = head.action.vlan_op;
      frame_o.op.vlan_tci    = head.action.vlan_tci;
      frame_o.op.set_eth_src = head.action.set_eth_src;
      frame_o.op.eth_src     = head.action.eth_src;
      frame_o.op.set_eth_dst = head.action.set_eth_dst;
      frame_o.op.eth_dst     = head.action.eth_dst;
      frame_o.op.set_ip_src  = head.action.set_ip_src && head.facts.info.ipv4;
      frame_o.op.ip_src      = head.action.ip_src;
      frame_o.op.set_ip_dst  = head.action.set_ip_dst && head.facts.info.ipv4;
      frame_o.op.ip_dst      = head.action.ip_dst;
      frame_o.op.set_dscp    = head.action.set_dscp && head.facts.ip;
      frame_o.op.dscp        = head.action.dscp;
      frame_o.op.set_l4_src  = head.action.set_l4_src && head.facts.info.l4;
      frame_o.op.l4_src      = head.action.l4_src;
      frame_o.op.set_l4_dst  = head.action.set_l4_dst && head.facts.info.l4;
      frame_o.op.l4_dst      = head.action.l4_dst;
      frame_o.op.dec_ttl     = head.action.dec_ttl && head.facts.ip;
    end
    frame_o.info        = head.facts.info;
    frame_o.old.dscp    = head.key.ip_tos;
    frame_o.old.ip_src  = head.key.ip_src[31:0];
    frame_o.old.ip_dst  = head.key.ip_dst[31:0];
    frame_o.old.l4_src  = head.key.l4_src;
    frame_o.old.l4_dst  = head.key.l4_dst;
    frame_o.tag.tdest   = head.hit ? head.action.queue : miss_queue_i;
    frame_o.tag.tuser   = {head.hit, rule_id};
    frame_o.tag.sf      = !cut_through;
    frame_o.tag.reserve = need;
  end

  assign frame_valid_o = admit;

  logic pass_q;
  logic capture_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q    <= 1'b0;
      capture_q <= 1'b0;
    end else if (due_i) begin
      pass_q    <= admit;
      capture_q <= has_record;
    end
  end

  assign pass_o           = pass_q;
  assign capture_o        = capture_q;

  // ===========================================================================
  // Exception records
  // ===========================================================================
  assign record_valid_o   = has_record;
  assign record_o.reason  = reason;
  assign record_o.seq     = start_seq_i;
  assign record_o.hit     = head.hit;
  assign record_o.rule_id = rule_id;
  assign record_o.key     = head.key;
  assign record_ready_o   = cut_through;
  assign record_length_o  = end_i.bytes;
  assign resolve_valid_o  = resolve && sf_record_q;
  assign resolve_send_o   = !end_i.drop;
  assign resolve_length_o = end_i.bytes;

  // ===========================================================================
  // Counters
  // ===========================================================================
  inv_port_cnt_t cnt_d;
  inv_port_cnt_t cnt_q;
  logic          resolve_count;

  assign resolve_count = resolve && !end_i.drop;

  always_comb begin
    cnt_d = '0;
    if (due_i && cut_through && !in_drop) begin
      cnt_d.hit              = classify && head.hit;
      cnt_d.miss             = classify && !head.hit;
      cnt_d.drop_late        = late;
      cnt_d.drop_miss        = drop_miss;
      cnt_d.drop_action      = drop_action;
      cnt_d.drop_ttl         = drop_ttl;
      cnt_d.edit_host        = edit_host;
      cnt_d.drop_output_full = out_full;
    end else if (resolve_count) begin
      cnt_d.hit              = sf_classified_q && sf_hit_q;
      cnt_d.miss             = sf_classified_q && !sf_hit_q;
      cnt_d.drop_late        = !sf_classified_q;
      cnt_d.drop_miss        = sf_drop_miss_q;
      cnt_d.drop_action      = sf_drop_action_q;
      cnt_d.drop_ttl         = sf_drop_ttl_q;
      cnt_d.edit_host        = sf_edit_host_q;
      cnt_d.drop_output_full = sf_out_full_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      cnt_q <= cnt_d;
    end
  end

  assign cnt_o = cnt_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_NEVER(result_overrun, res_valid_i && res_full)
  `INV_ASSERT_NEVER(fop_overrun, fop_push && fop_queue_full)
  `INV_ASSERT_NEVER(due_while_open, due_i && sf_open_q)
  `INV_ASSERT_NEVER(two_fop_sources, due_fop && resolve_fop)
  `INV_ASSERT_NEVER(owed_wrap, owed_up && !owed_send && (owed_q == '1))
  `INV_ASSERT(owed_bounded, 32'(owed_q) <= OWED_BOUND)
  `INV_ASSERT_NEVER(stale_after_due, due_pop && stale)
  `INV_ASSERT_NEVER(edit_host_admitted, admit && edit_host)
  `INV_ASSERT(one_fate, classify |-> $onehot({drop_miss, drop_action, tunnel_edit, drop_ttl,
                                              past_reach, forward}))
  `INV_ASSERT_NEVER(fate_unclassified,
                    !classify && (drop_miss || drop_action || edit_host || drop_ttl || forward))

`ifndef SYNTHESIS
  // Sequence numbers wrap, so results are compared only when they are close
  // in time. A shed port can skip any number of frames between two results.
  localparam int unsigned RECENT = 64;

  logic        [SEQ_W-1:0] last_res_seq_q;
  logic                    last_res_valid_q;
  int unsigned             since_res_q;
  logic        [SEQ_W-1:0] res_ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_res_seq_q   <= '0;
      last_res_valid_q <= 1'b0;
      since_res_q      <= 0;
    end else if (res_valid_i) begin
      last_res_seq_q   <= res_i.seq;
      last_res_valid_q <= 1'b1;
      since_res_q      <= 0;
    end else if (since_res_q < RECENT) begin
      since_res_q <= since_res_q + 1;
    end
  end

  assign res_ahead = res_i.seq - expect_q;

  `INV_ASSERT(results_in_order,
              res_valid_i && last_res_valid_q && (since_res_q < RECENT) |-> seq_older(
              last_res_seq_q, res_i.seq))
  // stale detection needs every result within half the sequence space of
  // the next frame due
  `INV_ASSERT(
      result_near_head,
      res_valid_i && expect_valid_q |-> (res_ahead < SEQ_W'(RECENT)) || (res_ahead >= SEQ_W'(2 ** SEQ_W - RECENT)))
`endif
  `INV_ASSERT_KNOWN(fop_valid_known, fop_valid_o)
  `INV_COVER(result_backlog, res_count >= 4)
  `INV_COVER(stale_discard, stale_pop)
  `INV_COVER(owed_limit, owed_high && due_i)

endmodule
