// =============================================================================
// inv_edit_pkg.sv : egress editor types and sizes
// =============================================================================

package inv_edit_pkg;

  import inv_pkg::*;

  // ===========================================================================
  // Sizes and timing
  // ===========================================================================

  // push to head of a RAM-backed inv_fifo
  localparam int unsigned RESULT_FIFO_LAT = 3;

  // A frame's first beat is read from the delay line this many cycles after
  // it was written, so its result is at the head of the result FIFO by then.
  localparam int unsigned HEAD_DELAY = RESULT_DEADLINE - INGRESS_BEAT_LAT + RESULT_FIFO_LAT;

  localparam int unsigned LINE_DEPTH = 64;
  localparam int unsigned LINE_PTR_W = $clog2(LINE_DEPTH);
  localparam int unsigned STAMP_W = 7;
  localparam int unsigned BYTES_W = 7;
  localparam int unsigned BEATS_W = 8;
  localparam int unsigned OUT_DEPTH = 512;
  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_LEVEL_W = OUT_PTR_W + 1;
  localparam int unsigned SF_RESERVE = (MAX_FRAME_BYTES + 4 + KEEP_W - 1) / KEEP_W;
  localparam int unsigned RESULT_DEPTH = 32;
  localparam int unsigned FOP_DEPTH = 4;
  // Discard ops owed to the op queue, the count from which frames are
  // dropped as late and keys are shed, and the most the count can reach
  // with the results of the keys still in the lookup.
  localparam int unsigned OWED_W = 7;
  localparam int unsigned OWED_LIMIT = 8;
  localparam int unsigned OWED_BOUND = OWED_LIMIT + RESULT_DEADLINE + RESULT_DEPTH;
  localparam int unsigned ELASTIC_DEPTH = 7;
  localparam int unsigned FRAME_DEPTH = 8;
  localparam int unsigned RECORD_DEPTH = 4;
  localparam int unsigned CAPTURE_DEPTH = 4;
  localparam int unsigned SUM_W = 21;
  // last word of the received frame that an edit may write
  localparam int unsigned REACH_WORD = 63;

  // ===========================================================================
  // Beats
  // ===========================================================================

  // delay line word
  typedef struct packed {
    logic [BEAT_W-1:0]  data;
    logic [BYTES_W-1:0] bytes;
    logic               first;
    logic               last;
    logic               drop;
  } line_beat_t;

  // editor input FIFO word
  typedef struct packed {
    logic [BEAT_W-1:0]  data;
    logic [BYTES_W-1:0] bytes;
    logic               last;
    logic               drop;
  } edit_beat_t;

  // beat on the rewrite pipeline, in output alignment; index 3 stands for
  // every beat after the third
  typedef struct packed {
    logic [BEAT_W-1:0]  data;
    logic [BYTES_W-1:0] bytes;
    logic               last;
    logic               drop;
    logic [1:0]         index;
  } pipe_beat_t;

  // ===========================================================================
  // Frame records
  // ===========================================================================

  // headers of an admitted frame; word offsets count 16-bit words of the
  // edited frame, after a push or pop
  typedef struct packed {
    logic [1:0]                              tags;
    logic                                    ipv4;
    logic                                    ipv6;
    logic [inv_parse_pkg::WORD_OFFSET_W-1:0] ip_word;
    logic                                    l4;
    logic                                    udp;
    logic [inv_parse_pkg::WORD_OFFSET_W-1:0] l4_word;
  } header_info_t;

  // Old values of the edited fields, taken from the key because the key
  // fields come from the same headers. An IPv4 checksum can lie in the beat
  // before the addresses, so the beats cannot supply them in time.
  typedef struct packed {
    logic [5:0]  dscp;
    logic [31:0] ip_src;
    logic [31:0] ip_dst;
    logic [15:0] l4_src;
    logic [15:0] l4_dst;
  } old_fields_t;

  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    logic [STAMP_W-1:0] due;
  } frame_start_t;

  typedef struct packed {
    logic [LEN_W-1:0]   bytes;
    logic [BEATS_W-1:0] beats;
    logic               drop;
  } frame_end_t;

  // the action without its kind and queue
  typedef struct packed {
    inv_vlan_op_e vlan_op;
    logic [15:0]  vlan_tci;
    logic         set_eth_src;
    logic [47:0]  eth_src;
    logic         set_eth_dst;
    logic [47:0]  eth_dst;
    logic         set_ip_src;
    logic [31:0]  ip_src;
    logic         set_ip_dst;
    logic [31:0]  ip_dst;
    logic         set_dscp;
    logic [5:0]   dscp;
    logic         set_l4_src;
    logic [15:0]  l4_src;
    logic         set_l4_dst;
    logic [15:0]  l4_dst;
    logic         dec_ttl;
  } edit_op_t;

  // what the output FIFO needs of a frame
  typedef struct packed {
    logic [QUEUE_W-1:0] tdest;
    logic [TUSER_W-1:0] tuser;
    logic               sf;
    logic [BEATS_W-1:0] reserve;
  } frame_tag_t;

  // admitted frame, from disposition to the editor
  typedef struct packed {
    edit_op_t     op;
    header_info_t info;
    old_fields_t  old;
    frame_tag_t   tag;
  } frame_edit_t;

  // headers and disposition facts, decided as a result enters the FIFO
  typedef struct packed {
    header_info_t info;
    logic         ip;
    logic         tunnel_edit;
    logic         ttl_expired;
    logic         past_reach;
  } result_facts_t;

  // result FIFO word
  typedef struct packed {
    logic [SEQ_W-1:0]     seq;
    logic                 hit;
    logic [RULE_ID_W-1:0] rule_id;
    result_facts_t        facts;
    inv_action_t          action;
    inv_key_t             key;
  } result_word_t;

  // exception record fields known at disposition
  typedef struct packed {
    inv_exc_reason_e      reason;
    logic [SEQ_W-1:0]     seq;
    logic                 hit;
    logic [RULE_ID_W-1:0] rule_id;
    inv_key_t             key;
  } record_head_t;

  // captured frame beat of a record
  typedef struct packed {
    logic [BEAT_W-1:0]  data;
    logic [BYTES_W-1:0] bytes;
    logic               last;
  } record_beat_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  // valid bytes of a contiguous tkeep
  function automatic logic [BYTES_W-1:0] keep_bytes(input logic [KEEP_W-1:0] keep);
    logic [BYTES_W-1:0] count;
    count = '0;
    for (int unsigned lane = 0; lane < KEEP_W; lane++) begin
      count = count + BYTES_W'(keep[lane]);
    end
    return count;
  endfunction

  function automatic logic [KEEP_W-1:0] bytes_keep(input logic [BYTES_W-1:0] bytes);
    logic [KEEP_W-1:0] keep;
    for (int unsigned lane = 0; lane < KEEP_W; lane++) begin
      keep[lane] = (BYTES_W'(lane) < bytes);
    end
    return keep;
  endfunction

  // network-order 16-bit word of a beat, by word index
  function automatic logic [15:0] beat_word(input logic [BEAT_W-1:0] data, input logic [4:0] index);
    logic [15:0] raw;
    raw = data[16*index+:16];
    return {raw[7:0], raw[15:8]};
  endfunction

  function automatic logic [BEAT_W-1:0] put_word(input logic [BEAT_W-1:0] data,
                                                 input logic [4:0] index, input logic [15:0] value);
    logic [BEAT_W-1:0] result;
    result = data;
    result[16*index+:16] = {value[7:0], value[15:8]};
    return result;
  endfunction

  // ones' complement fold of a wide sum
  function automatic logic [15:0] fold_sum(input logic [SUM_W-1:0] sum);
    logic [16:0] first;
    logic [15:0] second;
    first  = 17'(sum[15:0]) + 17'(sum[SUM_W-1:16]);
    second = first[15:0] + 16'(first[16]);
    return second;
  endfunction

  // sequence a is older than b, modulo the sequence width
  function automatic logic seq_older(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] gap;
    gap = b - a;
    return (gap != '0) && !gap[SEQ_W-1];
  endfunction

endpackage
