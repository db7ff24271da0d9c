// =============================================================================
// inv_parser.sv : programmable parse stages and key extraction
// =============================================================================

`include "inv_assert.svh"

module inv_parser #(
    parameter logic [inv_pkg::SRC_W-1:0] PORT = '0
) (
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    input  logic                                                              beat_valid_i,
    input  logic                                                              beat_first_i,
    input  logic                                                              beat_last_i,
    input  logic                            [inv_parse_pkg::WINDOW_BEATS-1:0] beat_slot_i,
    input  logic                            [            inv_pkg::BEAT_W-1:0] beat_data_i,
    input  logic                            [            inv_pkg::KEEP_W-1:0] beat_keep_i,
    input  logic                            [             inv_pkg::LEN_W-1:0] beat_length_i,
    input  logic                            [             inv_pkg::SEQ_W-1:0] seq_i,
    input  logic                                                              copy_i,
    input  inv_parse_pkg::inv_parse_graph_t [inv_parse_pkg::GRAPH_COPIES-1:0] graph_i,
    input  logic                                                              copy_next_valid_i,
    input  logic                                                              copy_next_i,
    output logic                            [inv_parse_pkg::GRAPH_COPIES-1:0] busy_o,
    output logic                                                              key_valid_o,
    output inv_pkg::inv_key_req_t                                             key_o
);

  import inv_pkg::*;
  import inv_parse_pkg::*;

  localparam int unsigned STAGES = PARSE_STAGES;
  localparam int unsigned INFO_W = $bits(inv_parse_info_t);
  localparam int unsigned WORD_SPAN = 2 ** (WORD_OFFSET_W + 1);
  localparam int unsigned CHECK_W = WORD_OFFSET_W + 2;

  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] PROTO_UDP = 8'd17;

  `INV_ASSERT_INIT(info_fits_meta, INFO_W <= META_W)
  `INV_ASSERT_INIT(window_words_fit, WINDOW_WORDS + 20 < WORD_SPAN)

  typedef logic [WINDOW_BEATS-1:0][BEAT_W-1:0] window_t;

  // ===========================================================================
  // Functions
  // ===========================================================================
  function automatic logic [WINDOW_BEATS-1:0] merge_beats(input int unsigned stage);
    logic [WINDOW_BEATS-1:0] merge;
    merge    = '0;
    merge[1] = (stage >= 2) && (stage <= BEAT1_STAGE);
    merge[2] = (stage >= 3) && (stage <= BEAT2_STAGE);
    return merge;
  endfunction

  function automatic logic [USABLE_W-1:0] usable_beats(input int unsigned stage);
    if (stage >= BEAT2_STAGE) return USABLE_W'(3);
    if (stage >= BEAT1_STAGE) return USABLE_W'(2);
    return USABLE_W'(1);
  endfunction

  // the frame's byte count and end, updated by its beat in the rx register
  function automatic inv_parse_frame_t frame_update(
      input inv_parse_frame_t frame, input logic beat_valid, input logic beat_first,
      input logic beat_last, input logic [LEN_W-1:0] beat_length);
    inv_parse_frame_t next;
    next = frame;
    if (beat_valid && frame.open) begin
      if (beat_first) begin
        next.open = 1'b0;
      end else begin
        next.open   = !beat_last;
        next.ended  = beat_last;
        next.length = beat_length;
      end
    end
    return next;
  endfunction

  function automatic inv_parse_records_t commit(
      input inv_parse_records_t held, input logic record, input inv_header_kind_e kind,
      input logic [WORD_OFFSET_W-1:0] offset, input logic [1:0] tags,
      input logic [USER_FLAGS-1:0] user);
    inv_parse_records_t next;
    next      = held;
    next.user = held.user | user;
    if (record) begin
      unique case (kind)
        HDR_L2: begin
          next.l2      = '{valid: 1'b1, offset: offset};
          next.l2_tags = tags;
        end
        HDR_IPV4, HDR_IPV6: begin
          next.ip         = '{valid: 1'b1, offset: offset};
          next.ip_v6      = kind == HDR_IPV6;
          next.next.valid = 1'b0;
          next.frag.valid = 1'b0;
        end
        HDR_SKIP: begin
          next.next = '{valid: 1'b1, offset: offset};
        end
        HDR_IPV6_FRAG: begin
          next.next = '{valid: 1'b1, offset: offset};
          next.frag = '{valid: 1'b1, offset: offset};
        end
        HDR_PORTS, HDR_ICMP: begin
          next.l4      = '{valid: 1'b1, offset: offset};
          next.l4_icmp = kind == HDR_ICMP;
        end
        HDR_TUNNEL: begin
          next.tunnel     = '{valid: 1'b1, offset: offset};
          next.l2.valid   = 1'b0;
          next.ip.valid   = 1'b0;
          next.next.valid = 1'b0;
          next.frag.valid = 1'b0;
          next.l4.valid   = 1'b0;
        end
      endcase
    end
    return next;
  endfunction

  // A pending header fails when the frame has ended before its end, and
  // passes once enough bytes have been seen or when a later step or the
  // extraction needs the decision, by which time the stream rules have
  // delivered every byte up to the header end.
  function automatic inv_parse_book_t resolve(input inv_parse_book_t book, input logic ended,
                                              input logic [LEN_W-1:0] length,
                                              input logic force_end);
    inv_parse_book_t next;
    logic [CHECK_W-1:0] end_bytes;
    logic fail;
    logic pass;
    next      = book;
    end_bytes = {1'b0, book.pending.header_end, 1'b0};
    fail      = ended && (length < LEN_W'(end_bytes));
    pass      = !fail && (force_end || (length >= LEN_W'(end_bytes)));
    if (book.pending.valid) begin
      if (fail) begin
        next.pending.valid = 1'b0;
        next.done          = 1'b1;
        next.malformed     = 1'b1;
        next.incomplete    = 1'b0;
      end else if (pass) begin
        next.pending.valid = 1'b0;
        next.records = commit(
            book.records,
            book.pending.record,
            book.pending.kind,
            book.pending.offset,
            book.pending.tags,
            book.pending.user
        );
      end
    end
    return next;
  endfunction

  // what a step found, taken into the book one stage later
  function automatic inv_parse_book_t absorb(
      input inv_parse_book_t book, input inv_parse_result_t result, input logic live_after);
    inv_parse_book_t next;
    next = book;
    if (result.stepped && !book.done) begin
      if (result.read_past || result.past_window) begin
        next.incomplete = 1'b1;
        next.done       = 1'b1;
      end else if (result.past_frame) begin
        next.malformed = 1'b1;
        next.done      = 1'b1;
      end else if (result.recorded) begin
        next.pending.valid      = 1'b1;
        next.pending.record     = !result.malformed;
        next.pending.kind       = result.kind;
        next.pending.offset     = result.offset;
        next.pending.header_end = result.header_end[WORD_OFFSET_W-1:0];
        next.pending.tags       = result.tags;
        next.pending.user       = result.user;
        next.malformed          = result.malformed;
        next.done               = result.malformed || !live_after;
      end
    end
    return next;
  endfunction

  function automatic logic [15:0] word_at(input window_t bytes_in, input int unsigned index);
    logic [8*WINDOW_BYTES-1:0] flat;
    flat = (8 * WINDOW_BYTES)'(bytes_in);
    if (index >= WINDOW_WORDS) return 16'h0000;
    return {flat[16*index+:8], flat[16*index+8+:8]};
  endfunction

  // ===========================================================================
  // Beat in the rx register
  // ===========================================================================
  logic [BEAT_W-1:0] beat_masked;

  always_comb begin
    for (int unsigned lane = 0; lane < KEEP_W; lane++) begin
      beat_masked[8*lane+:8] = beat_keep_i[lane] ? beat_data_i[8*lane+:8] : 8'h00;
    end
  end

  // ===========================================================================
  // Stages
  // ===========================================================================
  // Index 0 is the frame entering stage 1 from the rx register. Entry s of
  // the arrays holds the frame after stage s; its book holds what the steps
  // up to s - 1 found and the step of stage s keeps its own result.
  inv_parse_frame_t  frame_q      [STAGES+1];
  inv_parse_frame_t  frame_now    [STAGES+1];
  inv_parse_book_t   book_q       [STAGES+1];
  window_t           window_q     [STAGES+1];
  window_t           window_now   [STAGES+1];
  logic              step_valid   [STAGES+1];
  inv_parse_cursor_t step_cursor  [STAGES+1];
  inv_parse_result_t step_result  [STAGES+1];

  inv_parse_cursor_t start_cursor;

  always_comb begin
    start_cursor            = '0;
    start_cursor.live       = 1'b1;
    start_cursor.entry.kind = HDR_L2;
  end

  // frame entering stage 1
  inv_parse_frame_t start_frame;
  window_t          start_window;

  always_comb begin
    start_frame        = '0;
    start_frame.valid  = beat_valid_i && beat_first_i;
    start_frame.seq    = seq_i;
    start_frame.copy   = copy_i;
    start_frame.open   = !beat_last_i;
    start_frame.ended  = beat_last_i;
    start_frame.length = beat_length_i;
    start_window       = '0;
    start_window[0]    = beat_masked;
  end

  assign frame_q[0]     = start_frame;
  assign window_q[0]    = start_window;
  assign book_q[0]      = '0;
  assign step_valid[0]  = start_frame.valid;
  assign step_cursor[0] = start_cursor;
  assign step_result[0] = '0;

  for (genvar s = 1; s <= STAGES + 1; s++) begin : g_stage
    localparam logic [WINDOW_BEATS-1:0] MERGE = merge_beats(s);

    // frame and window as this cycle sees them
    inv_parse_frame_t frame;
    window_t          window_merged;

    always_comb begin
      frame = frame_update(frame_q[s-1], beat_valid_i, beat_first_i, beat_last_i, beat_length_i);
      window_merged = window_q[s-1];
      for (int unsigned beat = 1; beat < WINDOW_BEATS; beat++) begin
        if (MERGE[beat] && frame_q[s-1].open && beat_valid_i && !beat_first_i
            && beat_slot_i[beat]) begin
          window_merged[beat] = beat_masked;
        end
      end
    end

    assign frame_now[s-1]  = (s == 1) ? frame_q[0] : frame;
    assign window_now[s-1] = window_merged;

    if (s <= STAGES) begin : g_parse
      inv_parse_graph_t             graph;
      logic             [LEN_W-1:0] step_len;
      inv_parse_book_t              book;
      inv_parse_frame_t             frame_reg;
      inv_parse_book_t              book_reg;
      window_t                      window_reg;

      assign graph    = graph_i[frame_q[s-1].copy];
      assign step_len = frame_q[s-1].ended ? frame_q[s-1].length : '1;

      inv_parse_step #(
          .REGISTER_INPUTS(1'b0)
      ) u_step (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .valid_i      (step_valid[s-1]),
          .cursor_i     (step_cursor[s-1]),
          .window_i     ((8 * WINDOW_BYTES)'(window_now[s-1])),
          .usable_i     (usable_beats(s)),
          .frame_len_i  (step_len),
          .trans_i      (graph.trans),
          .tpid_enable_i(graph.tpid_enable),
          .tpid_i       (graph.tpid),
          .valid_o      (step_valid[s]),
          .cursor_o     (step_cursor[s]),
          .result_o     (step_result[s])
      );

      always_comb begin
        book = absorb(
          resolve(
            book_q[s-1],
            frame_now[s-1].ended,
            frame_now[s-1].length,
            step_result[s-1].stepped && !step_result[s-1].read_past
          ),
          step_result[s-1],
          step_cursor[s-1].live
        );
        if (s == 2) begin
          book.outer_tags = step_result[s-1].tags;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          frame_reg <= '0;
          book_reg  <= '0;
        end else begin
          frame_reg <= frame_now[s-1];
          book_reg  <= book;
        end
      end

      always_ff @(posedge clk_i) begin
        window_reg <= window_now[s-1];
      end

      assign frame_q[s]  = frame_reg;
      assign book_q[s]   = book_reg;
      assign window_q[s] = window_reg;
    end
  end

  // ===========================================================================
  // Graph copies in use
  // ===========================================================================
  logic [GRAPH_COPIES-1:0] busy_d;
  logic [GRAPH_COPIES-1:0] busy_q;

  always_comb begin
    busy_d = '0;
    if (copy_next_valid_i) begin
      busy_d[copy_next_i] = 1'b1;
    end
    for (int unsigned s = 0; s < STAGES - 1; s++) begin
      if (frame_now[s].valid) begin
        busy_d[frame_now[s].copy] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_d;
    end
  end

  assign busy_o = busy_q;

  // ===========================================================================
  // Final checks
  // ===========================================================================
  // A parse that the book has not seen end after stage 10 is incomplete,
  // unless a header still waiting turns out to be cut.
  inv_parse_book_t    book_last;
  inv_parse_book_t    book_final;
  logic               flag_malformed;
  logic               flag_incomplete;
  inv_parse_records_t records;
  window_t            window;

  assign window = window_now[STAGES];

  always_comb begin
    book_last = absorb(
      resolve(
        book_q[STAGES],
        frame_now[STAGES].ended,
        frame_now[STAGES].length,
        step_result[STAGES].stepped && !step_result[STAGES].read_past
      ),
      step_result[STAGES],
      step_cursor[STAGES].live
    );
    if (!book_last.done) begin
      book_last.incomplete = 1'b1;
      book_last.done       = 1'b1;
    end
    book_final = resolve(book_last, frame_now[STAGES].ended, frame_now[STAGES].length, 1'b1);
  end

  assign flag_malformed  = book_final.malformed;
  assign flag_incomplete = book_final.incomplete;
  assign records         = book_final.records;

  // ===========================================================================
  // Key extraction
  // ===========================================================================
  logic [15:0] mac_words [ 6];
  logic [15:0] type_words[ 3];
  logic [15:0] tci;
  logic [15:0] ip_words  [20];
  logic [15:0] next_word;
  logic [15:0] frag_word;
  logic [15:0] l4_words  [ 2];
  logic [15:0] vni_words [ 2];

  always_comb begin
    for (int unsigned index = 0; index < 6; index++) begin
      mac_words[index] = word_at(window, 32'(records.l2.offset) + index);
    end
    for (int unsigned index = 0; index < 3; index++) begin
      type_words[index] = word_at(window, 32'(records.l2.offset) + 6 + 2 * index);
    end
    tci = word_at(window, 32'(records.l2.offset) + 7);
    for (int unsigned index = 0; index < 20; index++) begin
      ip_words[index] = word_at(window, 32'(records.ip.offset) + index);
    end
    next_word = word_at(window, 32'(records.next.offset));
    frag_word = word_at(window, 32'(records.frag.offset) + 1);
    for (int unsigned index = 0; index < 2; index++) begin
      l4_words[index]  = word_at(window, 32'(records.l4.offset) + index);
      vni_words[index] = word_at(window, 32'(records.tunnel.offset) + 2 + index);
    end
  end

  logic                  ip_valid;
  logic                  l4_valid;
  logic            [7:0] ip_proto;
  logic            [7:0] ttl;
  inv_parse_info_t       info;
  inv_key_req_t          key_d;

  assign ip_valid = records.ip.valid;
  assign l4_valid = ip_valid && records.l4.valid;

  always_comb begin
    if (records.ip_v6) begin
      ip_proto = records.next.valid ? next_word[15:8] : ip_words[3][15:8];
      ttl      = ip_words[3][7:0];
    end else begin
      ip_proto = ip_words[4][7:0];
      ttl      = ip_words[4][15:8];
    end
  end

  always_comb begin
    info            = '0;
    info.outer_tags = book_final.outer_tags;
    info.tunnel     = records.tunnel.valid;
    info.ip_kind    = IP_NONE;
    info.l4_kind    = L4_NONE;
    if (ip_valid) begin
      info.ip_kind   = records.ip_v6 ? IP_V6 : IP_V4;
      info.ip_offset = records.ip.offset;
      info.ttl_low   = ttl <= 8'd1;
    end
    if (l4_valid && !records.l4_icmp) begin
      info.l4_offset = records.l4.offset;
      if (ip_proto == PROTO_TCP) begin
        info.l4_kind = L4_TCP;
      end else if (ip_proto == PROTO_UDP) begin
        info.l4_kind = L4_UDP;
      end
    end
  end

  always_comb begin
    key_d                            = '0;
    key_d.src                        = PORT;
    key_d.seq                        = frame_now[STAGES].seq;
    key_d.meta                       = META_W'(info);
    key_d.key.in_port                = 16'(PORT);
    key_d.key.flags.user             = records.user;
    key_d.key.flags.parse_incomplete = flag_incomplete;
    key_d.key.flags.header_malformed = flag_malformed;

    // tunnel
    if (records.tunnel.valid) begin
      key_d.key.tun_vni      = {vni_words[0], vni_words[1][15:8]};
      key_d.key.flags.tunnel = 1'b1;
    end

    // Ethernet
    if (records.l2.valid) begin
      key_d.key.eth_dst  = {mac_words[0], mac_words[1], mac_words[2]};
      key_d.key.eth_src  = {mac_words[3], mac_words[4], mac_words[5]};
      key_d.key.eth_type = type_words[records.l2_tags];
      if (records.l2_tags != '0) begin
        key_d.key.flags.vlan_tagged = 1'b1;
        key_d.key.vlan_pcp          = tci[15:13];
        key_d.key.vlan_id           = tci[11:0];
      end
    end

    // IP
    if (ip_valid) begin
      key_d.key.ip_proto = ip_proto;
      if (records.ip_v6) begin
        key_d.key.ip_src = {
          ip_words[4],
          ip_words[5],
          ip_words[6],
          ip_words[7],
          ip_words[8],
          ip_words[9],
          ip_words[10],
          ip_words[11]
        };
        key_d.key.ip_dst = {
          ip_words[12],
          ip_words[13],
          ip_words[14],
          ip_words[15],
          ip_words[16],
          ip_words[17],
          ip_words[18],
          ip_words[19]
        };
        key_d.key.ip_tos = {ip_words[0][11:8], ip_words[0][7:6]};
        key_d.key.ip_label = {ip_words[0][3:0], ip_words[1]};
        key_d.key.flags.ip_fragment = records.frag.valid && ((frag_word & 16'hFFF9) != '0);
      end else begin
        key_d.key.ip_src            = {IPV4_MAPPED_PREFIX, ip_words[6], ip_words[7]};
        key_d.key.ip_dst            = {IPV4_MAPPED_PREFIX, ip_words[8], ip_words[9]};
        key_d.key.ip_tos            = ip_words[0][7:2];
        key_d.key.flags.ip_fragment = ip_words[3][13] || (ip_words[3][12:0] != '0);
      end
    end

    // L4
    if (l4_valid) begin
      if (records.l4_icmp) begin
        key_d.key.l4_src = {8'h00, l4_words[0][15:8]};
        key_d.key.l4_dst = {8'h00, l4_words[0][7:0]};
      end else begin
        key_d.key.l4_src = l4_words[0];
        key_d.key.l4_dst = l4_words[1];
      end
    end
  end

  logic         key_valid_q;
  inv_key_req_t key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q <= 1'b0;
    end else begin
      key_valid_q <= frame_q[STAGES].valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_q[STAGES].valid) begin
      key_q <= key_d;
    end
  end

  assign key_valid_o = key_valid_q;
  assign key_o       = key_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [STAGES:1] open_frames;

  always_comb begin
    for (int unsigned s = 1; s <= STAGES; s++) begin
      open_frames[s] = frame_q[s].valid && frame_q[s].open;
    end
  end

  `INV_ASSERT(one_open_frame, $onehot0(open_frames))
  `INV_ASSERT(final_resolved,
              frame_q[STAGES].valid |-> book_final.done && !book_final.pending.valid)
  `INV_ASSERT(one_end_flag, frame_q[STAGES].valid |-> !(flag_malformed && flag_incomplete))
  `INV_ASSERT(step_follows_frame, step_valid[STAGES] == frame_q[STAGES].valid)
  `INV_ASSERT_KNOWN(key_valid_known, key_valid_o)
  `INV_ASSERT_KNOWN(busy_known, busy_o)
  `INV_COVER(pending_cut, frame_q[STAGES].valid && book_q[STAGES].pending.valid && flag_malformed)
  `INV_COVER(tunnel_key, key_valid_o && key_o.key.flags.tunnel)
  `INV_COVER(tag_dei_ignored,
             frame_q[STAGES].valid && records.l2.valid && (records.l2_tags != '0) && tci[12])
  `INV_COVER(long_extension_after_ip,
             frame_q[STAGES].valid && records.ip_v6 && records.next.valid && (next_word[7:0] != '0))

endmodule
