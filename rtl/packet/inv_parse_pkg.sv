// =============================================================================
// inv_parse_pkg.sv : parse graph types and sizes
// =============================================================================

package inv_parse_pkg;

  import inv_pkg::KEEP_W;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned PARSE_STATES = 32;
  localparam int unsigned PARSE_TRANSITIONS = 64;
  localparam int unsigned PARSE_STATE_W = $clog2(PARSE_STATES);

  localparam int unsigned WINDOW_BEATS = 3;
  localparam int unsigned WINDOW_BYTES = WINDOW_BEATS * KEEP_W;
  localparam int unsigned WINDOW_WORDS = WINDOW_BYTES / 2;
  localparam int unsigned BEAT_WORDS = KEEP_W / 2;
  localparam int unsigned USABLE_W = $clog2(WINDOW_BEATS + 1);

  // Header offsets and lengths count 16-bit words, because every header
  // length in the graph is even.
  localparam int unsigned WORD_OFFSET_W = $clog2(WINDOW_WORDS + 1);
  localparam int unsigned LOOK_AT_W = 5;
  localparam int unsigned LOOKAHEAD_W = 32;
  localparam int unsigned LENGTH_AT_W = 4;
  localparam int unsigned LENGTH_BASE_W = 7;
  localparam int unsigned HEADER_LEN_W = 11;
  localparam int unsigned USER_FLAGS = 3;

  // ===========================================================================
  // Header kinds
  // ===========================================================================
  typedef enum logic [2:0] {
    HDR_SKIP      = 3'd0,
    HDR_IPV4      = 3'd1,
    HDR_IPV6      = 3'd2,
    HDR_IPV6_FRAG = 3'd3,
    HDR_PORTS     = 3'd4,
    HDR_ICMP      = 3'd5,
    HDR_TUNNEL    = 3'd6,
    HDR_L2        = 3'd7
  } inv_header_kind_e;

  localparam int unsigned TPIDS = 4;
  localparam int unsigned MAX_TAGS = 2;

  // ===========================================================================
  // Parse stages
  // ===========================================================================
  // Stage s runs in cycle t + s. Beat 1 is usable from stage 4 and beat 2
  // from stage 6, the latest cycles at which the stream rules deliver them.
  localparam int unsigned PARSE_STAGES = 10;
  localparam int unsigned BEAT1_STAGE = 4;
  localparam int unsigned BEAT2_STAGE = 6;

  // ===========================================================================
  // Parse summary for the editor
  // ===========================================================================
  // It rides in the meta field of the key request and comes back with the
  // frame's result. The IP and L4 headers are those whose fields are in the
  // key; the editor applies header_malformed itself.
  typedef enum logic [1:0] {
    IP_NONE = 2'd0,
    IP_V4   = 2'd1,
    IP_V6   = 2'd2
  } inv_ip_kind_e;

  // L4_TCP and L4_UDP need a ports header and ip_proto 6 or 17
  typedef enum logic [1:0] {
    L4_NONE = 2'd0,
    L4_TCP  = 2'd1,
    L4_UDP  = 2'd2
  } inv_l4_kind_e;

  typedef struct packed {
    logic [1:0]               outer_tags;
    logic                     tunnel;
    inv_ip_kind_e             ip_kind;
    logic [WORD_OFFSET_W-1:0] ip_offset;
    inv_l4_kind_e             l4_kind;
    logic [WORD_OFFSET_W-1:0] l4_offset;
    logic                     ttl_low;
  } inv_parse_info_t;

  // ===========================================================================
  // Graph tables
  // ===========================================================================

  // Header length in words is
  // ((byte length_at of the header & length_mask) << (length_by_8 ? 2 : 1))
  // + length_base, so a zero mask gives a constant length.
  typedef struct packed {
    inv_header_kind_e         kind;
    logic [LOOK_AT_W-1:0]     look_a;
    logic [LOOK_AT_W-1:0]     look_b;
    logic [LENGTH_AT_W-1:0]   length_at;
    logic [7:0]               length_mask;
    logic                     length_by_8;
    logic [LENGTH_BASE_W-1:0] length_base;
  } inv_parse_state_t;

  // lookahead is {word at look_a, word at look_b}
  typedef struct packed {
    logic [PARSE_STATE_W-1:0] state;
    logic [LOOKAHEAD_W-1:0]   lookahead;
  } inv_parse_match_t;

  // A transition carries the entry of the state it selects, so that a step
  // never reads the state table after its match.
  typedef struct packed {
    logic                     last;
    logic                     malformed;
    logic [USER_FLAGS-1:0]    user;
    logic [PARSE_STATE_W-1:0] next_state;
    inv_parse_state_t         next;
  } inv_parse_action_t;

  typedef struct packed {
    logic              valid;
    inv_parse_match_t  value;
    inv_parse_match_t  mask;
    inv_parse_action_t action;
  } inv_parse_trans_t;

  typedef inv_parse_trans_t [PARSE_TRANSITIONS-1:0] inv_parse_trans_table_t;

  // one copy of the graph as the parse stages read it
  typedef struct packed {
    logic [TPIDS-1:0]       tpid_enable;
    logic [TPIDS-1:0][15:0] tpid;
    inv_parse_trans_table_t trans;
  } inv_parse_graph_t;

  localparam int unsigned GRAPH_COPIES = 2;

  // ===========================================================================
  // Step interface
  // ===========================================================================

  // where a frame's parse stands between two steps
  typedef struct packed {
    logic                     live;
    logic [PARSE_STATE_W-1:0] state;
    inv_parse_state_t         entry;
    logic [WORD_OFFSET_W-1:0] offset;
  } inv_parse_cursor_t;

  // what one step found; tags only for an L2 header
  typedef struct packed {
    logic                     stepped;
    logic                     recorded;
    inv_header_kind_e         kind;
    logic [WORD_OFFSET_W-1:0] offset;
    logic [1:0]               tags;
    logic [HEADER_LEN_W-1:0]  header_end;
    logic [USER_FLAGS-1:0]    user;
    logic                     malformed;
    logic                     past_frame;
    logic                     past_window;
    logic                     read_past;
  } inv_parse_result_t;

  // ===========================================================================
  // Parse stages
  // ===========================================================================

  // A header whose end could not yet be checked against the frame length
  // waits here until the length is known. record is 0 for a header that
  // ends the parse as malformed and only brings its user flags.
  typedef struct packed {
    logic                     valid;
    logic                     record;
    inv_header_kind_e         kind;
    logic [WORD_OFFSET_W-1:0] offset;
    logic [WORD_OFFSET_W-1:0] header_end;
    logic [1:0]               tags;
    logic [USER_FLAGS-1:0]    user;
  } inv_parse_pending_t;

  typedef struct packed {
    logic                     valid;
    logic [WORD_OFFSET_W-1:0] offset;
  } inv_parse_place_t;

  // innermost headers after the last tunnel header
  typedef struct packed {
    inv_parse_place_t      l2;
    logic [1:0]            l2_tags;
    inv_parse_place_t      ip;
    logic                  ip_v6;
    inv_parse_place_t      next;
    inv_parse_place_t      frag;
    inv_parse_place_t      l4;
    logic                  l4_icmp;
    inv_parse_place_t      tunnel;
    logic [USER_FLAGS-1:0] user;
  } inv_parse_records_t;

  // frame around its parse; length counts the bytes seen so far
  typedef struct packed {
    logic                      valid;
    logic [inv_pkg::SEQ_W-1:0] seq;
    logic                      copy;
    logic                      open;
    logic                      ended;
    logic [inv_pkg::LEN_W-1:0] length;
  } inv_parse_frame_t;

  // what the steps of a parse found so far
  typedef struct packed {
    logic               done;
    logic               malformed;
    logic               incomplete;
    logic [1:0]         outer_tags;
    inv_parse_pending_t pending;
    inv_parse_records_t records;
  } inv_parse_book_t;

endpackage
