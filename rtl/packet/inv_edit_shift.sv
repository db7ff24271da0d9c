// =============================================================================
// inv_edit_shift.sv : editor input FIFO and VLAN push and pop shifter
// =============================================================================

`include "inv_assert.svh"

module inv_edit_shift
  import inv_pkg::*;
  import inv_edit_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    // admitted frames and their beats
    input  logic        frame_valid_i,
    input  frame_edit_t frame_i,
    input  logic        beat_valid_i,
    input  edit_beat_t  beat_i,
    output logic        room_plain_o,
    output logic        room_push_o,
    // shifted beats
    output logic        out_valid_o,
    output pipe_beat_t  out_beat_o,
    output frame_edit_t out_frame_o
);

  localparam int unsigned ELASTIC_CNT_W = $clog2(ELASTIC_DEPTH + 3) + 1;
  localparam int unsigned FRAME_CNT_W = $clog2(FRAME_DEPTH + 3) + 1;
  localparam int unsigned DEBT_W = 4;
  localparam int unsigned TAG_BYTES = 4;

  // ===========================================================================
  // Input FIFOs
  // ===========================================================================
  edit_beat_t                     next_beat;
  logic                           next_valid;
  logic                           elastic_full;
  logic       [ELASTIC_CNT_W-1:0] elastic_count;
  logic                           load;

  inv_fifo #(
      .DEPTH(ELASTIC_DEPTH),
      .WIDTH($bits(edit_beat_t))
  ) u_elastic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (beat_valid_i),
      .wdata_i(beat_i),
      .full_o (elastic_full),
      .pop_i  (load),
      .valid_o(next_valid),
      .rdata_o(next_beat),
      .count_o(elastic_count)
  );

  frame_edit_t                   head_frame;
  logic                          head_frame_valid;
  logic                          frames_full;
  logic        [FRAME_CNT_W-1:0] frames_count;
  logic                          load_first;

  inv_fifo #(
      .DEPTH(FRAME_DEPTH),
      .WIDTH($bits(frame_edit_t))
  ) u_frames (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (frame_valid_i),
      .wdata_i(frame_i),
      .full_o (frames_full),
      .pop_i  (load_first),
      .valid_o(head_frame_valid),
      .rdata_o(head_frame),
      .count_o(frames_count)
  );

  // ===========================================================================
  // Room for another frame
  // ===========================================================================
  // The FIFO grows only in the cycle a pushed frame spends on its extra
  // beat. Its level never exceeds its count, plus one beat in flight from
  // the delay line, plus one beat for each pushed frame not yet finished.
  logic        [DEBT_W-1:0] debt_q;
  logic        [DEBT_W-1:0] debt_d;
  logic                     debt_up;
  logic                     debt_down;
  int unsigned              level;

  assign level        = 32'(elastic_count) + 32'(debt_q) + 1;
  assign room_plain_o = (level <= ELASTIC_DEPTH) && (32'(frames_count) < FRAME_DEPTH);
  assign room_push_o  = (level + 1 <= ELASTIC_DEPTH) && (32'(frames_count) < FRAME_DEPTH);

  // ===========================================================================
  // Shifter
  // ===========================================================================
  edit_beat_t                held_q;
  logic                      held_valid_q;
  logic        [        1:0] held_index_q;
  frame_edit_t               frame_q;
  logic                      frame_start_q;
  logic        [       31:0] spill_q;
  logic                      tail_q;
  logic        [BYTES_W-1:0] tail_bytes_q;
  logic                      tail_drop_q;
  logic        [        1:0] tail_index_q;
  logic                      pushing;
  logic                      popping;
  logic                      emit;
  logic                      grow;
  logic                      swallow;
  logic        [        1:0] next_index;

  assign pushing = (frame_q.op.vlan_op == VLAN_PUSH);
  assign popping = (frame_q.op.vlan_op == VLAN_POP) && (frame_q.info.tags != '0);
  assign emit = held_valid_q && (held_q.last || next_valid);
  assign grow = emit && pushing && held_q.last && (held_q.bytes > BYTES_W'(KEEP_W - TAG_BYTES));
  assign swallow = emit && popping && !held_q.last && next_beat.last
                && (next_beat.bytes <= BYTES_W'(TAG_BYTES));
  assign load = next_valid && (!held_valid_q || (emit && !grow));
  assign load_first = load && !swallow && (frame_start_q || (emit && held_q.last));
  assign next_index = (held_index_q == 2'd3) ? 2'd3 : held_index_q + 1'b1;

  assign debt_up = frame_valid_i && (frame_i.op.vlan_op == VLAN_PUSH);
  assign debt_down = tail_q || (emit && pushing && held_q.last && !grow);
  assign debt_d = debt_q + DEBT_W'(debt_up) - DEBT_W'(debt_down);

  // output beat of the held beat
  pipe_beat_t shifted;

  always_comb begin
    shifted       = '0;
    shifted.index = held_index_q;
    if (pushing) begin
      if (held_index_q == 2'd0) begin
        shifted.data = {
          held_q.data[BEAT_W-8*TAG_BYTES-1:96],
          frame_q.op.vlan_tci[7:0],
          frame_q.op.vlan_tci[15:8],
          8'h00,
          8'h81,
          held_q.data[95:0]
        };
      end else begin
        shifted.data = {held_q.data[BEAT_W-8*TAG_BYTES-1:0], spill_q};
      end
      shifted.bytes = (held_q.last && !grow) ? held_q.bytes + BYTES_W'(TAG_BYTES) : BYTES_W'(KEEP_W);
      shifted.last = held_q.last && !grow;
      shifted.drop = held_q.last && !grow && held_q.drop;
    end else if (popping) begin
      if (held_index_q == 2'd0) begin
        shifted.data = {next_beat.data[31:0], held_q.data[BEAT_W-1:128], held_q.data[95:0]};
      end else begin
        shifted.data = {next_beat.data[31:0], held_q.data[BEAT_W-1:32]};
      end
      if (held_q.last) begin
        shifted.bytes = held_q.bytes - BYTES_W'(TAG_BYTES);
      end else if (swallow) begin
        shifted.bytes = BYTES_W'(KEEP_W - TAG_BYTES) + next_beat.bytes;
      end else begin
        shifted.bytes = BYTES_W'(KEEP_W);
      end
      shifted.last = held_q.last || swallow;
      shifted.drop = held_q.last ? held_q.drop : (swallow && next_beat.drop);
    end else begin
      shifted.data  = held_q.data;
      shifted.bytes = held_q.bytes;
      shifted.last  = held_q.last;
      shifted.drop  = held_q.drop;
    end
  end

  // extra beat of a pushed frame
  pipe_beat_t tail_beat;

  always_comb begin
    tail_beat       = '0;
    tail_beat.data  = BEAT_W'(spill_q);
    tail_beat.bytes = tail_bytes_q;
    tail_beat.last  = 1'b1;
    tail_beat.drop  = tail_drop_q;
    tail_beat.index = tail_index_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      held_valid_q  <= 1'b0;
      held_index_q  <= '0;
      frame_q       <= '0;
      frame_start_q <= 1'b1;
      spill_q       <= '0;
      tail_q        <= 1'b0;
      tail_bytes_q  <= '0;
      tail_drop_q   <= 1'b0;
      tail_index_q  <= '0;
      debt_q        <= '0;
    end else begin
      debt_q <= debt_d;
      tail_q <= grow;
      if (grow) begin
        tail_bytes_q <= held_q.bytes - BYTES_W'(KEEP_W - TAG_BYTES);
        tail_drop_q  <= held_q.drop;
        tail_index_q <= next_index;
      end
      if (emit) begin
        spill_q <= held_q.data[BEAT_W-1-:32];
      end

      if (load && !swallow) begin
        held_q       <= next_beat;
        held_valid_q <= 1'b1;
        held_index_q <= load_first ? 2'd0 : next_index;
      end else if (emit) begin
        held_valid_q <= 1'b0;
      end

      if (load_first) begin
        frame_q       <= head_frame;
        frame_start_q <= 1'b0;
      end else if (emit && (held_q.last || swallow)) begin
        frame_start_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================
  logic        out_valid_q;
  pipe_beat_t  out_beat_q;
  frame_edit_t out_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_beat_q  <= '0;
      out_frame_q <= '0;
    end else begin
      out_valid_q <= emit || tail_q;
      if (emit || tail_q) begin
        out_beat_q  <= tail_q ? tail_beat : shifted;
        out_frame_q <= frame_q;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_beat_o  = out_beat_q;
  assign out_frame_o = out_frame_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_NEVER(elastic_overrun, beat_valid_i && elastic_full)
  `INV_ASSERT_NEVER(frames_overrun, frame_valid_i && frames_full)
  `INV_ASSERT_NEVER(frame_missing, load_first && !head_frame_valid)
  `INV_ASSERT_NEVER(tail_with_beat, tail_q && emit)
  `INV_ASSERT_NEVER(debt_wrap, debt_down && (debt_q == '0) && !debt_up)

endmodule
