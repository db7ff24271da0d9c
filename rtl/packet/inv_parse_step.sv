// =============================================================================
// inv_parse_step.sv : one step of the programmable parse graph
// =============================================================================

`include "inv_assert.svh"

module inv_parse_step #(
    parameter bit REGISTER_INPUTS = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input inv_parse_pkg::inv_parse_cursor_t cursor_i,
    input logic [8*inv_parse_pkg::WINDOW_BYTES-1:0] window_i,
    input logic [inv_parse_pkg::USABLE_W-1:0] usable_i,
    input logic [inv_pkg::LEN_W-1:0] frame_len_i,
    input inv_parse_pkg::inv_parse_trans_table_t trans_i,
    input logic [inv_parse_pkg::TPIDS-1:0] tpid_enable_i,
    input logic [inv_parse_pkg::TPIDS-1:0][15:0] tpid_i,
    output logic valid_o,
    output inv_parse_pkg::inv_parse_cursor_t cursor_o,
    output inv_parse_pkg::inv_parse_result_t result_o
);

  import inv_pkg::LEN_W;
  import inv_parse_pkg::*;

  localparam int unsigned INDEX_SPAN = 2 ** WORD_OFFSET_W;
  localparam int unsigned BYTE_INDEX_W = WORD_OFFSET_W + 1;
  localparam int unsigned BYTE_SPAN = 2 ** BYTE_INDEX_W;
  localparam int unsigned REACH_W = WORD_OFFSET_W + 1;
  localparam int unsigned SCALED_W = 10;
  localparam int unsigned ACTION_W = $bits(inv_parse_action_t);

  // L2 header in words: type word at 12 bytes, 14 bytes and 4 a tag, 22 read
  localparam int unsigned L2_TYPE_WORD = 6;
  localparam int unsigned TAG_WORDS = 2;
  localparam int unsigned L2_BASE_WORDS = 7;
  localparam int unsigned L2_REACH_WORDS = 11;

  localparam logic [3:0] IPV4_VERSION = 4'd4;
  localparam logic [3:0] IPV4_MIN_IHL = 4'd5;
  localparam logic [3:0] IPV6_VERSION = 4'd6;

  `INV_ASSERT_INIT(look_index_fits, WINDOW_WORDS + 2 ** LOOK_AT_W - 1 < INDEX_SPAN)
  `INV_ASSERT_INIT(length_index_fits, WINDOW_BYTES + 2 ** LENGTH_AT_W - 1 < BYTE_SPAN)
  `INV_ASSERT_INIT(header_end_fits,
                   WINDOW_WORDS + (255 << 2) + 2 ** LENGTH_BASE_W - 1 < 2 ** HEADER_LEN_W)

  // ===========================================================================
  // Inputs
  // ===========================================================================
  // A step synthesized alone registers its inputs, so that its timing is the
  // loop from one stage register to the next. Chained steps leave them out.
  logic                                              valid;
  inv_parse_cursor_t                                 cursor;
  logic                   [8*WINDOW_BYTES-1:0]       window;
  logic                   [      USABLE_W-1:0]       usable;
  logic                   [         LEN_W-1:0]       frame_len;
  inv_parse_trans_table_t                            trans;
  logic                   [         TPIDS-1:0]       tpid_enable;
  logic                   [         TPIDS-1:0][15:0] tpid;

  if (REGISTER_INPUTS) begin : g_input_reg
    logic                                              in_valid_q;
    inv_parse_cursor_t                                 in_cursor_q;
    logic                   [8*WINDOW_BYTES-1:0]       in_window_q;
    logic                   [      USABLE_W-1:0]       in_usable_q;
    logic                   [         LEN_W-1:0]       in_frame_len_q;
    inv_parse_trans_table_t                            in_trans_q;
    logic                   [         TPIDS-1:0]       in_tpid_enable_q;
    logic                   [         TPIDS-1:0][15:0] in_tpid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_valid_q  <= 1'b0;
        in_cursor_q <= '0;
      end else begin
        in_valid_q  <= valid_i;
        in_cursor_q <= cursor_i;
      end
    end

    always_ff @(posedge clk_i) begin
      in_window_q      <= window_i;
      in_usable_q      <= usable_i;
      in_frame_len_q   <= frame_len_i;
      in_trans_q       <= trans_i;
      in_tpid_enable_q <= tpid_enable_i;
      in_tpid_q        <= tpid_i;
    end

    assign valid       = in_valid_q;
    assign cursor      = in_cursor_q;
    assign window      = in_window_q;
    assign usable      = in_usable_q;
    assign frame_len   = in_frame_len_q;
    assign trans       = in_trans_q;
    assign tpid_enable = in_tpid_enable_q;
    assign tpid        = in_tpid_q;
  end else begin : g_input_wire
    assign valid       = valid_i;
    assign cursor      = cursor_i;
    assign window      = window_i;
    assign usable      = usable_i;
    assign frame_len   = frame_len_i;
    assign trans       = trans_i;
    assign tpid_enable = tpid_enable_i;
    assign tpid        = tpid_i;
  end

  inv_parse_state_t entry;

  assign entry = cursor.entry;

  // ===========================================================================
  // Window words and bytes
  // ===========================================================================
  // Byte 0 of the frame is the lowest byte of the window. Selects past the
  // window read zero.
  logic [INDEX_SPAN-1:0][15:0] words;
  logic [ BYTE_SPAN-1:0][ 7:0] bytes;

  always_comb begin
    bytes = '0;
    words = '0;
    for (int unsigned at = 0; at < WINDOW_BYTES; at++) begin
      bytes[at] = window[8*at+:8];
    end
    for (int unsigned word = 0; word < WINDOW_WORDS; word++) begin
      words[word] = {bytes[2*word], bytes[2*word+1]};
    end
  end

  // ===========================================================================
  // Lookahead and bytes read
  // ===========================================================================
  // An L2 header reads its type words at 12, 16 and 20 through the same
  // selects as the lookahead words of the other kinds.
  logic                                 is_l2;
  logic             [    LOOK_AT_W-1:0] look_a;
  logic             [    LOOK_AT_W-1:0] look_b;
  logic             [WORD_OFFSET_W-1:0] index_a;
  logic             [WORD_OFFSET_W-1:0] index_b;
  logic             [WORD_OFFSET_W-1:0] index_c;
  logic             [             15:0] word_a;
  logic             [             15:0] word_b;
  logic             [             15:0] word_c;
  inv_parse_match_t                     key;
  logic             [      REACH_W-1:0] reach;
  logic             [      REACH_W-1:0] reach_end;
  logic                                 read_past;
  logic                                 ready;

  assign is_l2   = entry.kind == HDR_L2;
  assign look_a  = is_l2 ? LOOK_AT_W'(L2_TYPE_WORD) : entry.look_a;
  assign look_b  = is_l2 ? LOOK_AT_W'(L2_TYPE_WORD + TAG_WORDS) : entry.look_b;
  assign index_a = cursor.offset + WORD_OFFSET_W'(look_a);
  assign index_b = cursor.offset + WORD_OFFSET_W'(look_b);
  assign index_c = cursor.offset + WORD_OFFSET_W'(L2_TYPE_WORD + 2 * TAG_WORDS);
  assign word_a  = words[index_a];
  assign word_b  = words[index_b];
  assign word_c  = words[index_c];

  // tags
  logic [ 1:0] tags;
  logic [15:0] ether_type;
  logic        tag_outer;
  logic        tag_inner;

  function automatic logic is_tpid(input logic [15:0] value, input logic [TPIDS-1:0] enable,
                                   input logic [TPIDS-1:0][15:0] values);
    logic found;
    found = 1'b0;
    for (int unsigned index = 0; index < TPIDS; index++) begin
      found = found | (enable[index] && (values[index] == value));
    end
    return found;
  endfunction

  assign tag_outer = is_tpid(word_a, tpid_enable, tpid);
  assign tag_inner = tag_outer && is_tpid(word_b, tpid_enable, tpid);

  always_comb begin
    tags       = 2'd0;
    ether_type = word_a;
    if (tag_inner) begin
      tags       = 2'd2;
      ether_type = word_c;
    end else if (tag_outer) begin
      tags       = 2'd1;
      ether_type = word_b;
    end
  end

  assign key.state = cursor.state;
  assign key.lookahead = is_l2 ? {ether_type, 16'h0000} : {word_a, word_b};

  // words from the header start up to the last one the step reads
  always_comb begin
    reach = REACH_W'(entry.look_a) + 1'b1;
    if (entry.look_b > entry.look_a) begin
      reach = REACH_W'(entry.look_b) + 1'b1;
    end
    if ((entry.length_mask != '0) && (REACH_W'(entry.length_at[LENGTH_AT_W-1:1]) >= reach)) begin
      reach = REACH_W'(entry.length_at[LENGTH_AT_W-1:1]) + 1'b1;
    end
    if (is_l2) begin
      reach = REACH_W'(L2_REACH_WORDS);
    end
  end

  assign reach_end = REACH_W'(cursor.offset) + reach;
  assign read_past = reach_end > REACH_W'(WINDOW_WORDS);
  assign ready     = reach_end <= REACH_W'(usable) * REACH_W'(BEAT_WORDS);

  // ===========================================================================
  // Header length
  // ===========================================================================
  logic [BYTE_INDEX_W-1:0] length_index;
  logic [             7:0] length_field;
  logic [    SCALED_W-1:0] scaled;
  logic [HEADER_LEN_W-1:0] header_end;
  logic                    out_frame;
  logic                    out_window;

  assign length_index = {cursor.offset, 1'b0} + BYTE_INDEX_W'(entry.length_at);
  assign length_field = bytes[length_index] & entry.length_mask;
  assign scaled = entry.length_by_8 ? {length_field, 2'b00} : {1'b0, length_field, 1'b0};

  always_comb begin
    if (is_l2) begin
      header_end = HEADER_LEN_W'(cursor.offset) + HEADER_LEN_W'(L2_BASE_WORDS)
                 + HEADER_LEN_W'({tags, 1'b0});
    end else begin
      header_end = HEADER_LEN_W'(cursor.offset) + HEADER_LEN_W'(scaled)
                 + HEADER_LEN_W'(entry.length_base);
    end
  end

  // a frame of odd length ends inside its last word
  assign out_window = !read_past && (header_end > HEADER_LEN_W'(WINDOW_WORDS));
  assign out_frame  = !read_past && !out_window && (LEN_W'(header_end) > (frame_len >> 1));

  // ===========================================================================
  // Version checks
  // ===========================================================================
  logic [7:0] first_byte;
  logic       bad_version;

  assign first_byte = words[cursor.offset][15:8];

  always_comb begin
    bad_version = 1'b0;
    if (entry.kind == HDR_IPV4) begin
      bad_version = (first_byte[7:4] != IPV4_VERSION) || (first_byte[3:0] < IPV4_MIN_IHL);
    end else if (entry.kind == HDR_IPV6) begin
      bad_version = first_byte[7:4] != IPV6_VERSION;
    end
  end

  // ===========================================================================
  // Transition match, lowest index first
  // ===========================================================================
  logic              [PARSE_TRANSITIONS-1:0] hit;
  logic              [PARSE_TRANSITIONS-1:0] first;
  logic                                      matched;
  inv_parse_action_t                         chosen;

  always_comb begin
    for (int unsigned index = 0; index < PARSE_TRANSITIONS; index++) begin
      hit[index] = trans[index].valid && (((key ^ trans[index].value) & trans[index].mask) == '0);
    end
  end

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int unsigned index = 0; index < PARSE_TRANSITIONS; index++) begin
      first[index] = hit[index] && !seen;
      seen = seen || hit[index];
    end
  end

  assign matched = |hit;

  logic [ACTION_W-1:0] chosen_bits;

  always_comb begin
    chosen_bits = '0;
    for (int unsigned index = 0; index < PARSE_TRANSITIONS; index++) begin
      chosen_bits = chosen_bits | (ACTION_W'(trans[index].action) & {ACTION_W{first[index]}});
    end
  end

  assign chosen = inv_parse_action_t'(chosen_bits);

  // ===========================================================================
  // Step outcome
  // ===========================================================================
  logic              stepped;
  logic              recorded;
  logic              carry_on;
  inv_parse_cursor_t cursor_d;
  inv_parse_result_t result_d;

  assign stepped  = valid && cursor.live && (ready || read_past);
  assign recorded = !read_past && !out_window && !out_frame;
  assign carry_on = recorded && !bad_version && matched && !chosen.last && !chosen.malformed;

  always_comb begin
    cursor_d = cursor;
    if (stepped) begin
      cursor_d.live   = carry_on;
      cursor_d.state  = chosen.next_state;
      cursor_d.entry  = chosen.next;
      cursor_d.offset = header_end[WORD_OFFSET_W-1:0];
    end
  end

  always_comb begin
    result_d             = '0;
    result_d.stepped     = stepped;
    result_d.recorded    = stepped && recorded;
    result_d.kind        = entry.kind;
    result_d.offset      = cursor.offset;
    result_d.tags        = (stepped && !read_past && is_l2) ? tags : '0;
    result_d.header_end  = header_end;
    result_d.user        = (stepped && recorded && !bad_version && matched) ? chosen.user : '0;
    result_d.malformed   = stepped && recorded && (bad_version || (matched && chosen.malformed));
    result_d.past_frame  = stepped && out_frame;
    result_d.past_window = stepped && out_window;
    result_d.read_past   = stepped && read_past;
  end

  // ===========================================================================
  // Output register
  // ===========================================================================
  logic              valid_q;
  inv_parse_cursor_t cursor_q;
  inv_parse_result_t result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      cursor_q <= '0;
      result_q <= '0;
    end else begin
      valid_q  <= valid;
      cursor_q <= cursor_d;
      result_q <= result_d;
    end
  end

  assign valid_o  = valid_q;
  assign cursor_o = cursor_q;
  assign result_o = result_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT(live_offset_in_window,
              valid_o && cursor_o.live |-> 32'(cursor_o.offset) <= WINDOW_WORDS)
  `INV_ASSERT(record_is_step, result_o.recorded |-> result_o.stepped)
  `INV_ASSERT(one_end_reason, $onehot0({result_o.read_past, result_o.past_window,
                                        result_o.past_frame}))
  `INV_ASSERT_KNOWN(valid_known, valid_o)
  `INV_ASSERT_KNOWN(live_known, valid_o && cursor_o.live)
  `INV_COVER(step_waits, valid && cursor.live && !stepped)
  `INV_COVER(no_match_ends, stepped && recorded && !matched)
  `INV_COVER(later_entry_wins, stepped && matched && !first[0] && hit[PARSE_TRANSITIONS-1])
  `INV_COVER(window_before_frame, stepped && out_window && (LEN_W'(header_end) > (frame_len >> 1)))

endmodule

