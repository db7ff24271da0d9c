// =============================================================================
// tb_parse_step.sv : parse step against a byte-level reference
// =============================================================================

`timescale 1ns / 1ps

module tb_parse_step;

  import inv_parse_pkg::*;

  localparam int unsigned LEN_W = inv_pkg::LEN_W;
  localparam int unsigned RANDOM_VECTORS = 40000;
  localparam int unsigned TRANS_BITS = $bits(inv_parse_trans_t);
  localparam int unsigned ENTRY_BITS = $bits(inv_parse_state_t);
  localparam int unsigned MATCH_BITS = $bits(inv_parse_match_t);

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  int unsigned checks;
  int unsigned errors;

  task automatic check(input bit cond, input string what);
    checks++;
    if (!cond) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Steps under test
  // ---------------------------------------------------------------------------
  // The same inputs drive a step with input registers (two cycles) and a
  // chained step without them (one cycle).
  logic                                              valid;
  inv_parse_cursor_t                                 cursor;
  logic                   [8*WINDOW_BYTES-1:0]       window;
  logic                   [      USABLE_W-1:0]       usable;
  logic                   [         LEN_W-1:0]       frame_len;
  inv_parse_trans_table_t                            trans;
  logic                   [         TPIDS-1:0]       tpid_enable;
  logic                   [         TPIDS-1:0][15:0] tpid;

  logic                                              alone_valid;
  inv_parse_cursor_t                                 alone_cursor;
  inv_parse_result_t                                 alone_result;
  logic                                              chained_valid;
  inv_parse_cursor_t                                 chained_cursor;
  inv_parse_result_t                                 chained_result;

  inv_parse_step #(
      .REGISTER_INPUTS(1'b1)
  ) u_alone (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .valid_i      (valid),
      .cursor_i     (cursor),
      .window_i     (window),
      .usable_i     (usable),
      .frame_len_i  (frame_len),
      .trans_i      (trans),
      .tpid_enable_i(tpid_enable),
      .tpid_i       (tpid),
      .valid_o      (alone_valid),
      .cursor_o     (alone_cursor),
      .result_o     (alone_result)
  );

  inv_parse_step #(
      .REGISTER_INPUTS(1'b0)
  ) u_chained (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .valid_i      (valid),
      .cursor_i     (cursor),
      .window_i     (window),
      .usable_i     (usable),
      .frame_len_i  (frame_len),
      .trans_i      (trans),
      .tpid_enable_i(tpid_enable),
      .tpid_i       (tpid),
      .valid_o      (chained_valid),
      .cursor_o     (chained_cursor),
      .result_o     (chained_result)
  );

  // ---------------------------------------------------------------------------
  // Reference step
  // ---------------------------------------------------------------------------
  // Works on byte positions of the frame: the header starts at byte 2 *
  // offset, a lookahead word at byte 2 * look is {that byte, the next}, and
  // a step may use only bytes below 64 * usable. A step that needs a byte
  // past the window ends the parse as incomplete. Otherwise the header
  // length in bytes is (field & mask) * (4 or 8) + 2 * base, a header past
  // the window ends it as incomplete, whatever the frame length, and one
  // past the frame as malformed. A header inside both is recorded, an IPv4
  // or IPv6 header of the wrong version ends the parse as malformed, and
  // the transitions pick the next state: none matching, a last entry or a
  // malformed marker ends the parse.
  // An L2 header reads bytes up to 21, takes up to two tags by the TPID
  // values and looks ahead with {EtherType, 0}.
  typedef struct {
    bit                valid;
    inv_parse_cursor_t cursor;
    bit                stepped;
    bit                recorded;
    inv_header_kind_e  kind;
    int unsigned       header_byte;
    int unsigned       user;
    bit                malformed;
    bit                past_frame;
    bit                past_window;
    bit                read_past;
    int unsigned       tags;
    int unsigned       end_byte;
    int unsigned       hits;
  } expect_t;

  function automatic int unsigned frame_byte(input logic [8*WINDOW_BYTES-1:0] bytes,
                                             input int unsigned at);
    return (at < WINDOW_BYTES) ? int'(bytes[8*at+:8]) : 0;
  endfunction

  function automatic bit tpid_hit(input int unsigned value);
    for (int index = 0; index < TPIDS; index++) begin
      if (tpid_enable[index] && int'(tpid[index]) == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned frame_word(input logic [8*WINDOW_BYTES-1:0] bytes,
                                             input int unsigned at);
    return 256 * frame_byte(bytes, at) + frame_byte(bytes, at + 1);
  endfunction

  function automatic int unsigned l2_tags(input int unsigned start,
                                          input logic [8*WINDOW_BYTES-1:0] bytes);
    if (!tpid_hit(frame_word(bytes, start + 12))) return 0;
    if (!tpid_hit(frame_word(bytes, start + 16))) return 1;
    return 2;
  endfunction

  function automatic logic [PARSE_STATE_W+LOOKAHEAD_W-1:0] match_key(
      input inv_parse_cursor_t cur, input logic [8*WINDOW_BYTES-1:0] bytes);
    int unsigned start;
    logic [LOOKAHEAD_W-1:0] look;
    start = 2 * int'(cur.offset);
    if (cur.entry.kind == HDR_L2) begin
      look = {16'(frame_word(bytes, start + 12 + 4 * l2_tags(start, bytes))), 16'h0000};
      return {cur.state, look};
    end
    look[31:24] = 8'(frame_byte(bytes, start + 2 * int'(cur.entry.look_a)));
    look[23:16] = 8'(frame_byte(bytes, start + 2 * int'(cur.entry.look_a) + 1));
    look[15:8]  = 8'(frame_byte(bytes, start + 2 * int'(cur.entry.look_b)));
    look[7:0]   = 8'(frame_byte(bytes, start + 2 * int'(cur.entry.look_b) + 1));
    return {cur.state, look};
  endfunction

  function automatic expect_t reference(
      input bit in_valid, input inv_parse_cursor_t cur, input logic [8*WINDOW_BYTES-1:0] bytes,
      input int unsigned beats, input int unsigned length, input inv_parse_trans_table_t graph);
    expect_t                                     out;
    int unsigned                                 start;
    int unsigned                                 last_byte;
    int unsigned                                 header_bytes;
    int unsigned                                 header_end;
    int                                          winner;
    logic        [PARSE_STATE_W+LOOKAHEAD_W-1:0] key;

    out = '{kind: HDR_SKIP, default: '0};
    out.valid = in_valid;
    out.cursor = cur;
    if (!in_valid || !cur.live) return out;

    start = 2 * int'(cur.offset);
    out.kind = cur.entry.kind;
    out.header_byte = start;
    last_byte = start + 2 * int'(cur.entry.look_a) + 1;
    if (start + 2 * int'(cur.entry.look_b) + 1 > last_byte) begin
      last_byte = start + 2 * int'(cur.entry.look_b) + 1;
    end
    if (cur.entry.length_mask != 0 && start + int'(cur.entry.length_at) > last_byte) begin
      last_byte = start + int'(cur.entry.length_at);
    end
    if (cur.entry.kind == HDR_L2) begin
      last_byte = start + 21;
    end

    if (last_byte >= WINDOW_BYTES) begin
      out.stepped = 1'b1;
      out.read_past = 1'b1;
      out.cursor.live = 1'b0;
      return out;
    end
    if (last_byte >= 64 * beats) return out;

    out.stepped = 1'b1;
    if (cur.entry.kind == HDR_L2) begin
      out.tags = l2_tags(start, bytes);
      header_bytes = 14 + 4 * out.tags;
    end else begin
      header_bytes = (frame_byte(bytes, start + int'(cur.entry.length_at)) &
                      int'(cur.entry.length_mask)) * (cur.entry.length_by_8 ? 8 : 4) +
          2 * int'(cur.entry.length_base);
    end
    header_end   = start + header_bytes;
    out.end_byte = header_end;
    if (header_end > WINDOW_BYTES) begin
      out.past_window = 1'b1;
      out.cursor.live = 1'b0;
      return out;
    end
    if (header_end > length) begin
      out.past_frame  = 1'b1;
      out.cursor.live = 1'b0;
      return out;
    end

    out.recorded = 1'b1;
    if ((cur.entry.kind == HDR_IPV4 && (frame_byte(
            bytes, start
        ) / 16 != 4 || frame_byte(
            bytes, start
        ) % 16 < 5)) || (cur.entry.kind == HDR_IPV6 && frame_byte(
            bytes, start
        ) / 16 != 6)) begin
      out.malformed   = 1'b1;
      out.cursor.live = 1'b0;
      return out;
    end
    key = match_key(cur, bytes);
    winner = -1;
    for (int index = PARSE_TRANSITIONS - 1; index >= 0; index--) begin
      if (graph[index].valid && ((key & graph[index].mask) == (graph[index].value
                                                              & graph[index].mask))) begin
        winner = index;
        out.hits++;
      end
    end
    if (winner < 0) begin
      out.cursor.live = 1'b0;
      return out;
    end
    out.user = int'(graph[winner].action.user);
    out.malformed = graph[winner].action.malformed;
    out.cursor.live = !graph[winner].action.last && !graph[winner].action.malformed;
    out.cursor.state = graph[winner].action.next_state;
    out.cursor.entry = graph[winner].action.next;
    out.cursor.offset = WORD_OFFSET_W'(header_end / 2);
    return out;
  endfunction

  // ---------------------------------------------------------------------------
  // Comparison
  // ---------------------------------------------------------------------------
  expect_t alone_queue  [$];
  expect_t chained_queue[$];

  task automatic compare(input string name, input expect_t want, input logic got_valid,
                         input inv_parse_cursor_t got_cursor, input inv_parse_result_t got);
    check(got_valid == want.valid, $sformatf(
          "%s valid %0b, expected %0b", name, got_valid, want.valid));
    if (!want.valid) return;
    check(got_cursor.live == want.cursor.live, $sformatf(
          "%s live %0b, expected %0b", name, got_cursor.live, want.cursor.live));
    check(got.stepped == want.stepped, $sformatf(
          "%s stepped %0b, expected %0b", name, got.stepped, want.stepped));
    check(got.recorded == want.recorded, $sformatf(
          "%s recorded %0b, expected %0b", name, got.recorded, want.recorded));
    check(int'(got.user) == want.user, $sformatf(
          "%s user %0d, expected %0d", name, got.user, want.user));
    check(got.malformed == want.malformed, $sformatf(
          "%s malformed %0b, expected %0b", name, got.malformed, want.malformed));
    check(got.past_frame == want.past_frame, $sformatf(
          "%s past_frame %0b, expected %0b", name, got.past_frame, want.past_frame));
    check(got.past_window == want.past_window, $sformatf(
          "%s past_window %0b, expected %0b", name, got.past_window, want.past_window));
    check(got.read_past == want.read_past, $sformatf(
          "%s read_past %0b, expected %0b", name, got.read_past, want.read_past));
    check(int'(got.tags) == want.tags, $sformatf(
          "%s tags %0d, expected %0d", name, got.tags, want.tags));
    if (want.stepped && !want.read_past) begin
      check(2 * int'(got.header_end) == want.end_byte, $sformatf(
            "%s header end at byte %0d, expected %0d", name, 2 * got.header_end, want.end_byte));
    end
    if (want.stepped) begin
      check(got.kind == want.kind, $sformatf(
            "%s kind %s, expected %s", name, got.kind.name(), want.kind.name()));
      check(2 * int'(got.offset) == want.header_byte, $sformatf(
            "%s header at byte %0d, expected %0d", name, 2 * got.offset, want.header_byte));
    end
    if (want.cursor.live || !want.stepped) begin
      check(got_cursor == want.cursor, $sformatf(
            "%s cursor %h, expected %h", name, got_cursor, want.cursor));
    end
  endtask

  bit compare_on;

  always @(posedge clk) begin
    if (rst_n && compare_on) begin
      if (chained_queue.size() > 1) begin
        compare("chained", chained_queue.pop_front(), chained_valid, chained_cursor,
                chained_result);
      end
      if (alone_queue.size() > 2) begin
        compare("alone", alone_queue.pop_front(), alone_valid, alone_cursor, alone_result);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // drive one set of inputs for a cycle and queue what both steps must give
  expect_t last_expect;

  task automatic apply();
    last_expect = reference(valid, cursor, window, int'(usable), int'(frame_len), trans);
    alone_queue.push_back(last_expect);
    chained_queue.push_back(last_expect);
    @(posedge clk);
    #0.1;
  endtask

  // flush both pipelines with idle cycles
  task automatic drain();
    valid = 1'b0;
    repeat (3) apply();
  endtask

  function automatic inv_parse_state_t random_entry();
    inv_parse_state_t entry;
    entry = inv_parse_state_t'(ENTRY_BITS'({$urandom, $urandom}));
    entry.kind = inv_header_kind_e'($urandom_range(7));
    entry.look_a = LOOK_AT_W'($urandom_range(($urandom_range(3) == 0) ? 31 : 4));
    entry.look_b = LOOK_AT_W'($urandom_range(($urandom_range(3) == 0) ? 31 : 4));
    case ($urandom_range(
        3
    ))
      0: entry.length_mask = '0;
      1: entry.length_mask = 8'h0F;
      2: entry.length_mask = 8'h03;
      default: ;
    endcase
    if ($urandom_range(1) == 0) entry.length_base = LENGTH_BASE_W'($urandom_range(24));
    return entry;
  endfunction

  function automatic logic [WINDOW_BYTES*8-1:0] random_window();
    logic [WINDOW_BYTES*8-1:0] bytes;
    for (int word = 0; word < WINDOW_BYTES / 4; word++) begin
      bytes[32*word+:32] = $urandom;
    end
    return bytes;
  endfunction

  // A random graph in which a few entries are made to match the current
  // key, each under its own random mask, so that matches and first-match
  // order are exercised often.
  task automatic random_table(input int unsigned plants);
    logic [PARSE_STATE_W+LOOKAHEAD_W-1:0] key;
    key = match_key(cursor, window);
    for (int index = 0; index < PARSE_TRANSITIONS; index++) begin
      trans[index] = inv_parse_trans_t'(TRANS_BITS'({$urandom, $urandom, $urandom, $urandom}));
      trans[index].valid = ($urandom_range(7) != 0);
      trans[index].action.next = random_entry();
      trans[index].action.last = ($urandom_range(7) == 0);
      trans[index].action.malformed = ($urandom_range(15) == 0);
      trans[index].mask.state = '1;
    end
    for (int plant = 0; plant < int'(plants); plant++) begin
      int index;
      index = $urandom_range(PARSE_TRANSITIONS - 1);
      trans[index].mask = inv_parse_match_t'(MATCH_BITS'({$urandom, $urandom} & {$urandom, $urandom}));
      trans[index].value = inv_parse_match_t'(key ^ (MATCH_BITS'({$urandom, $urandom})
                                                     & ~trans[index].mask));
    end
  endtask

  task automatic random_vector();
    valid = ($urandom_range(9) != 0);
    window = random_window();
    cursor.live = ($urandom_range(9) != 0);
    cursor.state = PARSE_STATE_W'($urandom_range(PARSE_STATES - 1));
    cursor.entry = random_entry();
    case ($urandom_range(
        3
    ))
      0: cursor.offset = WORD_OFFSET_W'($urandom_range(WINDOW_WORDS));
      1: cursor.offset = WORD_OFFSET_W'($urandom_range(WINDOW_WORDS, WINDOW_WORDS - 24));
      default: cursor.offset = WORD_OFFSET_W'($urandom_range(40));
    endcase
    usable = ($urandom_range(3) == 0) ? USABLE_W'($urandom_range(WINDOW_BEATS)) :
        USABLE_W'(WINDOW_BEATS);
    case ($urandom_range(
        3
    ))
      0: frame_len = LEN_W'($urandom_range(WINDOW_BYTES + 100, 60));
      1: frame_len = LEN_W'($urandom_range(inv_pkg::MAX_FRAME_BYTES, WINDOW_BYTES + 1));
      default:
      frame_len = LEN_W'($urandom_range(2 * int'(cursor.offset) + 80, 2 * int'(cursor.offset)));
    endcase
    // TPID values, often at the words an L2 header reads
    for (int index = 0; index < TPIDS; index++) begin
      tpid_enable[index] = ($urandom_range(3) != 0);
      tpid[index] = 16'($urandom);
    end
    if ($urandom_range(1) == 0) begin
      int unsigned start;
      start = 2 * int'(cursor.offset);
      for (int t = 0; t < 2; t++) begin
        if (start + 13 + 4 * t < WINDOW_BYTES && $urandom_range(3) != 0) begin
          tpid[$urandom_range(TPIDS-1)] = 16'(frame_word(window, start + 12 + 4 * t));
        end
      end
    end
    random_table($urandom_range(4));
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  // an IPv4 header with options at byte 14, then TCP
  localparam int unsigned IP_AT = 14;

  function automatic inv_parse_state_t ipv4_entry();
    inv_parse_state_t entry;
    entry = '0;
    entry.kind = HDR_IPV4;
    entry.look_a = 5'd3;  // flags and fragment offset
    entry.look_b = 5'd4;  // TTL and protocol
    entry.length_at = 4'd0;
    entry.length_mask = 8'h0F;
    entry.length_by_8 = 1'b0;
    entry.length_base = '0;
    return entry;
  endfunction

  function automatic inv_parse_state_t ports_entry();
    inv_parse_state_t entry;
    entry = '0;
    entry.kind = HDR_PORTS;
    entry.length_base = 7'd10;  // 20 bytes
    return entry;
  endfunction

  function automatic inv_parse_trans_t arc(
      input int unsigned state, input logic [31:0] look_value, input logic [31:0] look_mask,
      input int unsigned next_state, input inv_parse_state_t next);
    inv_parse_trans_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.value.state = PARSE_STATE_W'(state);
    entry.mask.state = '1;
    entry.value.lookahead = look_value;
    entry.mask.lookahead = look_mask;
    entry.action.next_state = PARSE_STATE_W'(next_state);
    entry.action.next = next;
    return entry;
  endfunction

  task automatic set_byte(input int unsigned at, input logic [7:0] value);
    window[8*at+:8] = value;
  endtask

  task automatic ipv4_frame(input int unsigned ihl, input logic [7:0] proto);
    window = random_window();
    set_byte(IP_AT, {4'd4, 4'(ihl)});
    set_byte(IP_AT + 6, 8'h40);  // don't fragment, offset 0
    set_byte(IP_AT + 7, 8'h00);
    set_byte(IP_AT + 9, proto);
  endtask

  task automatic start_ipv4();
    valid = 1'b1;
    cursor = '0;
    cursor.live = 1'b1;
    cursor.state = 5'd1;
    cursor.entry = ipv4_entry();
    cursor.offset = WORD_OFFSET_W'(IP_AT / 2);
    usable = USABLE_W'(WINDOW_BEATS);
    frame_len = LEN_W'(1500);
  endtask

  // the TCP transition of the IPv4 state: offset 0, protocol 6
  function automatic inv_parse_trans_t ipv4_tcp();
    return arc(1, 32'h0000_0006, 32'h1FFF_00FF, 2, ports_entry());
  endfunction

  task automatic directed();
    inv_parse_trans_t spare;

    // an IPv4 header of 24 bytes at 14 goes to TCP at 38
    for (int index = 0; index < PARSE_TRANSITIONS; index++) trans[index] = '0;
    trans[10] = ipv4_tcp();
    ipv4_frame(6, 8'd6);
    start_ipv4();
    apply();
    check(
        last_expect.stepped && last_expect.recorded && last_expect.cursor.live
          && last_expect.cursor.state == 5'd2 && last_expect.cursor.offset == 7'd19
          && last_expect.cursor.entry.kind == HDR_PORTS,
        "reference: IPv4 to TCP at byte 38");

    // first match wins, an invalid entry below is skipped
    spare = arc(1, 32'h0000_0006, 32'h0000_00FF, 7, ports_entry());
    spare.action.user = 3'b101;
    trans[4] = spare;
    trans[4].valid = 1'b0;
    trans[7] = spare;
    trans[7].action.next_state = 5'd8;
    apply();
    check(last_expect.cursor.state == 5'd8 && last_expect.user == 5,
          "reference: lowest valid match wins");
    trans[4].valid = 1'b1;
    apply();
    check(last_expect.cursor.state == 5'd7, "reference: entry 4 wins once valid");

    // no match ends the parse with the header recorded
    for (int index = 0; index < PARSE_TRANSITIONS; index++) trans[index] = '0;
    trans[10] = ipv4_tcp();
    ipv4_frame(5, 8'd47);
    apply();
    check(last_expect.recorded && !last_expect.cursor.live && last_expect.user == 0,
          "reference: no match ends the parse");

    // a matching entry of another state is ignored
    trans[3] = arc(9, 32'h0000_002F, 32'h0000_00FF, 4, ports_entry());
    apply();
    check(!last_expect.cursor.live, "reference: state is part of the match");

    // last flag and malformed marker
    trans[2] = arc(1, 32'h0000_002F, 32'h0000_00FF, 4, ports_entry());
    trans[2].action.last = 1'b1;
    trans[2].action.user = 3'b010;
    apply();
    check(
        last_expect.recorded && !last_expect.cursor.live && last_expect.user == 2
          && !last_expect.malformed,
        "reference: last entry ends with its flags");
    trans[2].action.last = 1'b0;
    trans[2].action.malformed = 1'b1;
    apply();
    check(!last_expect.cursor.live && last_expect.malformed, "reference: malformed marker");

    // length rules: field by 8 plus base, constant only
    for (int index = 0; index < PARSE_TRANSITIONS; index++) trans[index] = '0;
    trans[0] = arc(1, '0, '0, 3, ports_entry());
    ipv4_frame(5, 8'd6);
    start_ipv4();
    cursor.entry.length_at   = 4'd1;
    cursor.entry.length_mask = 8'hFF;
    cursor.entry.length_by_8 = 1'b1;
    cursor.entry.length_base = 7'd4;
    set_byte(IP_AT + 1, 8'd2);
    apply();
    check(last_expect.cursor.offset == 7'((IP_AT + 2 * 8 + 8) / 2), "reference: 2 * 8 + 8 bytes");
    cursor.entry.length_mask = 8'h00;
    cursor.entry.length_base = 7'd20;
    apply();
    check(last_expect.cursor.offset == 7'((IP_AT + 40) / 2), "reference: constant 40 bytes");
    cursor.entry.length_mask = 8'h0F;
    cursor.entry.length_by_8 = 1'b0;
    cursor.entry.length_base = 7'd0;
    set_byte(IP_AT + 1, 8'hF3);
    apply();
    check(last_expect.cursor.offset == 7'((IP_AT + 12) / 2), "reference: masked field by 4");

    // header ending at the frame end, past it, and past it by an odd byte
    cursor = '0;
    start_ipv4();
    ipv4_frame(5, 8'd6);
    frame_len = LEN_W'(IP_AT + 20);
    apply();
    check(last_expect.recorded && last_expect.cursor.live, "reference: header ends at frame end");
    frame_len = LEN_W'(IP_AT + 19);
    apply();
    check(last_expect.past_frame && !last_expect.cursor.live, "reference: header past frame end");
    frame_len = LEN_W'(IP_AT + 18);
    apply();
    check(last_expect.past_frame, "reference: header two bytes past frame end");

    // header past the window, header ending at the window end, lookahead past it
    frame_len = LEN_W'(1500);
    cursor.offset = WORD_OFFSET_W'((WINDOW_BYTES - 18) / 2);
    set_byte(WINDOW_BYTES - 18, 8'h45);
    apply();
    check(last_expect.past_window && !last_expect.past_frame && !last_expect.recorded,
          "reference: header past the window");
    frame_len = LEN_W'(WINDOW_BYTES - 10);
    apply();
    check(last_expect.past_window && !last_expect.past_frame && !last_expect.cursor.live,
          "reference: header past the window and the frame is incomplete");
    frame_len = LEN_W'(WINDOW_BYTES - 1);
    cursor.offset = WORD_OFFSET_W'((WINDOW_BYTES - 20) / 2);
    set_byte(WINDOW_BYTES - 20, 8'h45);
    apply();
    check(last_expect.past_frame && !last_expect.past_window,
          "reference: header at the window end past the frame end");
    frame_len = LEN_W'(1500);
    cursor.offset = WORD_OFFSET_W'((WINDOW_BYTES - 20) / 2);
    set_byte(WINDOW_BYTES - 20, 8'h45);
    apply();
    check(
        last_expect.recorded && last_expect.cursor.live
          && 32'(last_expect.cursor.offset) == WINDOW_WORDS,
        "reference: header ends at window end");
    cursor.offset = WORD_OFFSET_W'(WINDOW_WORDS - 4);
    apply();
    check(last_expect.read_past && !last_expect.cursor.live, "reference: lookahead past window");
    cursor.offset = WORD_OFFSET_W'(WINDOW_WORDS);
    apply();
    check(last_expect.read_past, "reference: header starting at window end");
    frame_len = LEN_W'(100);
    apply();
    check(last_expect.read_past && !last_expect.past_frame,
          "reference: unreadable header is incomplete even past the frame end");

    // waiting for beats: the lookahead at bytes 70-79 needs beat 1
    frame_len = LEN_W'(1500);
    cursor.offset = WORD_OFFSET_W'(60 / 2);
    set_byte(60, 8'h45);
    usable = USABLE_W'(1);
    apply();
    check(!last_expect.stepped && last_expect.cursor == cursor, "reference: step waits for beat 1");
    usable = USABLE_W'(2);
    apply();
    check(last_expect.stepped && last_expect.recorded, "reference: step runs with beat 1");
    usable = USABLE_W'(0);
    cursor.offset = WORD_OFFSET_W'(WINDOW_WORDS - 1);
    apply();
    check(last_expect.stepped && last_expect.read_past,
          "reference: unreadable header ends without waiting");

    // an ended parse and an empty cycle pass through
    cursor.live = 1'b0;
    usable = USABLE_W'(WINDOW_BEATS);
    apply();
    check(!last_expect.stepped && last_expect.cursor == cursor, "reference: ended parse passes");
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  int unsigned matched_steps;
  int unsigned order_steps;
  int unsigned waits;
  int unsigned both_steps;

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    compare_on = 1'b0;
    valid = 1'b0;
    cursor = '0;
    window = '0;
    usable = '0;
    frame_len = '0;
    trans = '0;
    tpid_enable = 4'b0011;
    tpid = {16'h0000, 16'h0000, 16'h88A8, 16'h8100};
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;
    compare_on = 1'b1;

    directed();

    for (int vector = 0; vector < RANDOM_VECTORS; vector++) begin
      random_vector();
      apply();
      if (last_expect.recorded && last_expect.cursor.live) matched_steps++;
      if (last_expect.recorded && last_expect.hits > 1) order_steps++;
      if (valid && cursor.live && !last_expect.stepped) waits++;
      if (last_expect.past_window && last_expect.end_byte > frame_len) begin
        both_steps++;
      end
    end
    drain();

    check(matched_steps > RANDOM_VECTORS / 10, $sformatf("continuing steps %0d", matched_steps));
    check(waits > RANDOM_VECTORS / 100, $sformatf("waiting steps %0d", waits));
    check(both_steps > RANDOM_VECTORS / 200, $sformatf(
          "headers past the window and the frame %0d", both_steps));
    check(order_steps > RANDOM_VECTORS / 20, $sformatf("steps with several matches %0d", order_steps
          ));
    check(alone_queue.size() == 2 && chained_queue.size() == 1, "every vector compared");
    inv_tb_pkg::report_verdict(checks, errors);
  end

  initial begin
    #2000000;
    $display("TEST FAILED watchdog");
    $fatal(1);
  end

endmodule
