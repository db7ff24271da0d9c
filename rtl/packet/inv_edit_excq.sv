// =============================================================================
// inv_edit_excq.sv : exception records of one port, in frame order
// =============================================================================

`include "inv_assert.svh"

module inv_edit_excq
  import inv_pkg::*;
  import inv_edit_pkg::*;
#(
    parameter logic [SRC_W-1:0] PORT = '0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // record raised at disposition, ready when the frame's fate is known
    input  logic                       record_valid_i,
    input  record_head_t               record_i,
    input  logic                       record_ready_i,
    input  logic         [  LEN_W-1:0] record_length_i,
    // fate of a store-and-forward frame
    input  logic                       resolve_valid_i,
    input  logic                       resolve_send_i,
    input  logic         [  LEN_W-1:0] resolve_length_i,
    // beats leaving the delay line
    input  logic                       capture_i,
    input  logic                       read_valid_i,
    input  logic         [ BEAT_W-1:0] read_data_i,
    input  logic         [BYTES_W-1:0] read_bytes_i,
    input  logic                       read_first_i,
    input  logic                       read_last_i,
    // to inv_excp
    output logic                       exc_hdr_valid_o,
    output inv_exc_hdr_t               exc_hdr_o,
    output logic                       exc_beat_valid_o,
    output logic         [ BEAT_W-1:0] exc_beat_data_o,
    output logic         [ KEEP_W-1:0] exc_beat_keep_o,
    output logic                       exc_beat_last_o
);

  localparam int unsigned REC_PTR_W = $clog2(RECORD_DEPTH);
  localparam int unsigned REC_CNT_W = $clog2(RECORD_DEPTH + 3) + 1;
  localparam int unsigned CAP_CNT_W = $clog2(CAPTURE_DEPTH + 3) + 1;

  typedef enum logic [1:0] {
    REC_PENDING = 2'd0,
    REC_SEND    = 2'd1,
    REC_CANCEL  = 2'd2
  } record_state_e;

  // ===========================================================================
  // Records
  // ===========================================================================
  // The record heads sit in a FIFO. Length and state sit beside it in flops
  // because a store-and-forward record is settled after it was queued.
  record_head_t                  rec_head;
  logic                          rec_valid;
  logic                          rec_full;
  logic                          rec_pop;
  logic          [REC_CNT_W-1:0] rec_count;
  logic          [REC_PTR_W-1:0] rec_wr_q;
  logic          [REC_PTR_W-1:0] rec_rd_q;
  logic          [REC_PTR_W-1:0] pending_q;
  logic                          pending_valid_q;
  logic          [    LEN_W-1:0] length_q        [RECORD_DEPTH];
  record_state_e                 state_q         [RECORD_DEPTH];

  inv_fifo #(
      .DEPTH(RECORD_DEPTH),
      .WIDTH($bits(record_head_t))
  ) u_records (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (record_valid_i),
      .wdata_i(record_i),
      .full_o (rec_full),
      .pop_i  (rec_pop),
      .valid_o(rec_valid),
      .rdata_o(rec_head),
      .count_o(rec_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_wr_q        <= '0;
      rec_rd_q        <= '0;
      pending_q       <= '0;
      pending_valid_q <= 1'b0;
      for (int unsigned slot = 0; slot < RECORD_DEPTH; slot++) begin
        length_q[slot] <= '0;
        state_q[slot]  <= REC_PENDING;
      end
    end else begin
      if (record_valid_i) begin
        rec_wr_q           <= rec_wr_q + 1'b1;
        length_q[rec_wr_q] <= record_length_i;
        state_q[rec_wr_q]  <= record_ready_i ? REC_SEND : REC_PENDING;
        if (!record_ready_i) begin
          pending_q       <= rec_wr_q;
          pending_valid_q <= 1'b1;
        end
      end
      if (resolve_valid_i) begin
        length_q[pending_q] <= resolve_length_i;
        state_q[pending_q]  <= resolve_send_i ? REC_SEND : REC_CANCEL;
        pending_valid_q     <= 1'b0;
      end
      if (rec_pop) begin
        rec_rd_q <= rec_rd_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Captured frame beats
  // ===========================================================================
  logic                         second_q;
  logic                         capture;
  record_beat_t                 capture_word;
  record_beat_t                 beat_head;
  logic                         beat_valid;
  logic                         beat_full;
  logic                         beat_pop;
  logic         [CAP_CNT_W-1:0] beat_count;

  assign capture            = read_valid_i && capture_i && (read_first_i || second_q);
  assign capture_word.data  = read_data_i;
  assign capture_word.bytes = read_bytes_i;
  assign capture_word.last  = read_last_i || !read_first_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
    end else if (read_valid_i) begin
      second_q <= read_first_i && !read_last_i;
    end
  end

  inv_fifo #(
      .DEPTH(CAPTURE_DEPTH),
      .WIDTH($bits(record_beat_t))
  ) u_beats (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (capture),
      .wdata_i(capture_word),
      .full_o (beat_full),
      .pop_i  (beat_pop),
      .valid_o(beat_valid),
      .rdata_o(beat_head),
      .count_o(beat_count)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  // The header leaves with the first beat, and only once every captured beat
  // of the record is in the FIFO, so a second beat follows in the next cycle.
  // inv_excp relies on that to stream a record without a gap. A cancelled
  // record drains its beats without sending them.
  record_state_e head_state;
  logic          hdr_sent_q;
  logic          beats_ready;
  logic          send_hdr;
  logic          send_beat;
  logic          beat_go;

  assign head_state  = state_q[rec_rd_q];
  assign beats_ready = beat_valid && (beat_head.last || (32'(beat_count) >= 2));
  assign send_hdr    = rec_valid && (head_state == REC_SEND) && !hdr_sent_q && beats_ready;
  assign send_beat   = (head_state == REC_SEND) && (hdr_sent_q || send_hdr);
  assign beat_go     = rec_valid && beat_valid && ((head_state == REC_CANCEL) || send_beat);
  assign beat_pop    = beat_go;
  assign rec_pop     = beat_go && beat_head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_sent_q <= 1'b0;
    end else if (rec_pop) begin
      hdr_sent_q <= 1'b0;
    end else if (send_hdr) begin
      hdr_sent_q <= 1'b1;
    end
  end

  assign exc_hdr_valid_o        = send_hdr;
  assign exc_hdr_o.meta.reason  = rec_head.reason;
  assign exc_hdr_o.meta.port    = PORT;
  assign exc_hdr_o.meta.seq     = rec_head.seq;
  assign exc_hdr_o.meta.hit     = rec_head.hit;
  assign exc_hdr_o.meta.rule_id = rec_head.rule_id;
  assign exc_hdr_o.meta.length  = length_q[rec_rd_q];
  assign exc_hdr_o.key          = rec_head.key;

  assign exc_beat_valid_o       = beat_go && (head_state == REC_SEND);
  assign exc_beat_data_o        = beat_head.data;
  assign exc_beat_keep_o        = bytes_keep(beat_head.bytes);
  assign exc_beat_last_o        = beat_head.last;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_NEVER(record_overrun, record_valid_i && rec_full)
  `INV_ASSERT_NEVER(capture_overrun, capture && beat_full)
  `INV_ASSERT_NEVER(resolve_without_pending, resolve_valid_i && !pending_valid_q)
  `INV_ASSERT_NEVER(two_pending, record_valid_i && !record_ready_i && pending_valid_q)
  `INV_ASSERT(beats_of_records, 32'(beat_count) <= 2 * 32'(rec_count))
  `INV_ASSERT(header_first, exc_beat_valid_o |-> (hdr_sent_q || send_hdr))
  `INV_ASSERT(header_with_beat, exc_hdr_valid_o |-> exc_beat_valid_o)
  `INV_ASSERT(beats_back_to_back, exc_beat_valid_o && !exc_beat_last_o |=> exc_beat_valid_o)

endmodule
