// =============================================================================
// inv_edit_line.sv : per-port delay line and frame queues
// =============================================================================

`include "inv_assert.svh"

module inv_edit_line
  import inv_pkg::*;
  import inv_edit_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   beat_valid_i,
    input  inv_beat_t              beat_i,
    output logic       [SEQ_W-1:0] start_seq_o,
    output logic                   end_valid_o,
    output frame_end_t             end_o,
    input  logic                   end_pop_i,
    output logic                   due_o,
    output logic                   read_valid_o,
    output line_beat_t             read_o
);

  localparam int unsigned QUEUE_CNT_W = $clog2(LINE_DEPTH + 3) + 1;

  // ===========================================================================
  // Write side
  // ===========================================================================
  logic       [   STAMP_W-1:0] now_q;
  logic       [  LINE_PTR_W:0] wr_ptr_q;
  logic       [  LINE_PTR_W:0] rd_ptr_q;
  logic       [LINE_DEPTH-1:0] last_flag_q;
  logic       [   BEATS_W-1:0] frame_beats_q;
  logic       [   BEATS_W-1:0] frame_beats;
  logic                        in_frame_q;
  line_beat_t                  wr_word;

  assign wr_word.data  = beat_i.data;
  assign wr_word.bytes = keep_bytes(beat_i.keep);
  assign wr_word.first = beat_i.first;
  assign wr_word.last  = beat_i.last;
  assign wr_word.drop  = (beat_i.drop != DROP_NONE);

  assign frame_beats   = beat_i.first ? BEATS_W'(1) : frame_beats_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q         <= '0;
      wr_ptr_q      <= '0;
      last_flag_q   <= '0;
      frame_beats_q <= '0;
      in_frame_q    <= 1'b0;
    end else begin
      now_q <= now_q + 1'b1;
      if (beat_valid_i) begin
        wr_ptr_q                              <= wr_ptr_q + 1'b1;
        last_flag_q[wr_ptr_q[LINE_PTR_W-1:0]] <= beat_i.last;
        frame_beats_q                         <= frame_beats;
        in_frame_q                            <= !beat_i.last;
      end
    end
  end

  // frame start queue
  logic                           start_push;
  frame_start_t                   start_word;
  logic                           start_full;
  logic                           start_valid;
  logic                           start_pop;
  frame_start_t                   start_head;
  logic         [QUEUE_CNT_W-1:0] start_count;

  assign start_push     = beat_valid_i && beat_i.first;
  assign start_word.seq = beat_i.seq;
  assign start_word.due = now_q + STAMP_W'(HEAD_DELAY);

  inv_fifo #(
      .DEPTH(LINE_DEPTH),
      .WIDTH($bits(frame_start_t))
  ) u_start (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (start_push),
      .wdata_i(start_word),
      .full_o (start_full),
      .pop_i  (start_pop),
      .valid_o(start_valid),
      .rdata_o(start_head),
      .count_o(start_count)
  );

  // frame end queue, one cycle behind the last beat
  logic                         end_push_q;
  logic       [    BEATS_W-1:0] end_beats_q;
  logic       [    BYTES_W-1:0] end_tail_q;
  logic                         end_drop_q;
  frame_end_t                   end_word;
  logic                         end_full;
  logic       [QUEUE_CNT_W-1:0] end_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_push_q  <= 1'b0;
      end_beats_q <= '0;
      end_tail_q  <= '0;
      end_drop_q  <= 1'b0;
    end else begin
      end_push_q <= beat_valid_i && beat_i.last;
      if (beat_valid_i && beat_i.last) begin
        end_beats_q <= frame_beats;
        end_tail_q  <= wr_word.bytes;
        end_drop_q  <= wr_word.drop;
      end
    end
  end

  assign end_word.bytes = {end_beats_q - 1'b1, 6'd0} + LEN_W'(end_tail_q);
  assign end_word.beats = end_beats_q;
  assign end_word.drop  = end_drop_q;

  inv_fifo #(
      .DEPTH(LINE_DEPTH),
      .WIDTH($bits(frame_end_t))
  ) u_end (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (end_push_q),
      .wdata_i(end_word),
      .full_o (end_full),
      .pop_i  (end_pop_i),
      .valid_o(end_valid_o),
      .rdata_o(end_o),
      .count_o(end_count)
  );

  // ===========================================================================
  // Head
  // ===========================================================================
  // A first beat waits for its due stamp. The other beats leave as soon as
  // they are written, so a frame never falls behind its first beat's delay.
  logic               at_first_q;
  logic               read_q;
  logic               read_first_q;
  logic               avail;
  logic [STAMP_W-1:0] stamp_gap;
  logic               due_reached;
  logic               read;

  assign avail       = (wr_ptr_q != rd_ptr_q);
  assign stamp_gap   = now_q - start_head.due;
  assign due_reached = start_valid && !stamp_gap[STAMP_W-1];
  assign read        = avail && (!at_first_q || due_reached);
  assign due_o       = read && at_first_q;
  assign start_pop   = due_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q     <= '0;
      at_first_q   <= 1'b1;
      read_q       <= 1'b0;
      read_first_q <= 1'b0;
    end else begin
      read_q       <= read;
      read_first_q <= due_o;
      if (read) begin
        rd_ptr_q   <= rd_ptr_q + 1'b1;
        at_first_q <= last_flag_q[rd_ptr_q[LINE_PTR_W-1:0]];
      end
    end
  end

  inv_ram_1r1w #(
      .DEPTH(LINE_DEPTH),
      .WIDTH($bits(line_beat_t))
  ) u_line (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (beat_valid_i),
      .waddr_i(wr_ptr_q[LINE_PTR_W-1:0]),
      .wdata_i(wr_word),
      .re_i   (read),
      .raddr_i(rd_ptr_q[LINE_PTR_W-1:0]),
      .rdata_o(read_o)
  );

  assign read_valid_o = read_q;
  assign start_seq_o  = start_head.seq;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_INIT(line_holds_delay, LINE_DEPTH >= HEAD_DELAY + 1)
  `INV_ASSERT_INIT(stamp_holds_delay, HEAD_DELAY < (1 << (STAMP_W - 1)))
  `INV_ASSERT_NEVER(line_overrun,
                    beat_valid_i && ((wr_ptr_q - rd_ptr_q) == (LINE_PTR_W + 1)'(LINE_DEPTH)))
  `INV_ASSERT_NEVER(start_overrun, start_push && start_full)
  `INV_ASSERT_NEVER(end_overrun, end_push_q && end_full)
  `INV_ASSERT_NEVER(end_pop_empty, end_pop_i && !end_valid_o)
  `INV_ASSERT(starts_in_line, 32'(start_count) <= 32'(wr_ptr_q - rd_ptr_q))
  `INV_ASSERT(ends_follow_starts, 32'(end_count) <= 32'(start_count) + 1)
  `INV_ASSERT(first_after_last, beat_valid_i |-> (beat_i.first == !in_frame_q))
  `INV_ASSERT(frame_within_limit,
              beat_valid_i && !beat_i.first |-> (frame_beats_q < BEATS_W'(SF_RESERVE)))
  `INV_ASSERT(head_on_time, due_o |-> (stamp_gap == '0))
  `INV_ASSERT(due_beat_is_first, read_q |-> (read_o.first == read_first_q))

endmodule
