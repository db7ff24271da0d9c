// =============================================================================
// inv_excp.sv : exception record rate limit and merge
// =============================================================================

`include "inv_assert.svh"

module inv_excp
  import inv_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // only the token bucket fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  inv_cfg_t                                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [NUM_PORTS-1:0]             hdr_valid_i,
    input  inv_exc_hdr_t [NUM_PORTS-1:0]             hdr_i,
    input  logic         [NUM_PORTS-1:0]             beat_valid_i,
    input  logic         [NUM_PORTS-1:0][BEAT_W-1:0] beat_data_i,
    input  logic         [NUM_PORTS-1:0][KEEP_W-1:0] beat_keep_i,
    input  logic         [NUM_PORTS-1:0]             beat_last_i,
    output logic                                     m_axis_tvalid_o,
    output logic         [   BEAT_W-1:0]             m_axis_tdata_o,
    output logic         [   KEEP_W-1:0]             m_axis_tkeep_o,
    output logic                                     m_axis_tlast_o,
    input  logic                                     m_axis_tready_i,
    output logic         [NUM_PORTS-1:0]             sent_o,
    output logic         [NUM_PORTS-1:0]             refused_o
);

  localparam int unsigned RECORDS = 8;
  localparam int unsigned MAX_BURST = 8;
  localparam int unsigned TOKEN_W = 4;
  localparam int unsigned HELD_W = 4;
  localparam int unsigned EXC_META_W = $bits(inv_exc_meta_t);
  // A record stops counting against its port's room when its key beat is
  // taken by the sink, so its two frame beats can still be waiting behind
  // the frame beats of 8 newer records.
  localparam int unsigned FRAME_BEATS = 2;
  localparam int unsigned BEAT_DEPTH = FRAME_BEATS * RECORDS + FRAME_BEATS;
  localparam int unsigned KEY_CNT_W = $clog2(RECORDS + 3) + 1;
  localparam int unsigned BEAT_CNT_W = $clog2(BEAT_DEPTH + 3) + 1;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
  } exc_beat_t;

  typedef enum logic [1:0] {
    PART_KEY   = 2'd0,
    PART_META  = 2'd1,
    PART_FRAME = 2'd2
  } record_part_e;

  // merge side, per port
  logic          [NUM_PORTS-1:0] key_head_valid;
  inv_key_t      [NUM_PORTS-1:0] key_head;
  logic          [NUM_PORTS-1:0] key_pop;
  logic          [NUM_PORTS-1:0] meta_head_valid;
  inv_exc_meta_t [NUM_PORTS-1:0] meta_head;
  logic          [NUM_PORTS-1:0] meta_pop;
  logic          [NUM_PORTS-1:0] beat_head_valid;
  exc_beat_t     [NUM_PORTS-1:0] beat_head;
  logic          [NUM_PORTS-1:0] beat_pop;
  logic          [NUM_PORTS-1:0] record_gone;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port

    // =========================================================================
    // Token bucket
    // =========================================================================
    // The period timer runs only while the bucket is below its burst, so a
    // record offered a period after the bucket was emptied finds a token.
    // A TOKEN_CFG write fills the bucket and clears the timer at the start
    // of its cycle, so a record in the same cycle is charged to the new bucket.
    logic [       15:0] timer_q;
    logic [TOKEN_W-1:0] tokens_q;
    logic [TOKEN_W-1:0] burst;
    logic [       15:0] period;
    logic [       15:0] timer;
    logic [TOKEN_W-1:0] tokens;
    logic [TOKEN_W-1:0] after_take;
    logic               gain;
    logic [ HELD_W-1:0] held_q;
    logic               accept;
    logic               refuse;

    assign burst      = (cfg_i.token_burst[port] > 4'(MAX_BURST)) ? TOKEN_W'(MAX_BURST)
                                                                 : cfg_i.token_burst[port];
    assign period = (cfg_i.token_period[port] == '0) ? 16'd1 : cfg_i.token_period[port];
    assign timer = cfg_i.token_write[port] ? '0 : timer_q;
    assign tokens = (cfg_i.token_write[port] || (tokens_q > burst)) ? burst : tokens_q;
    assign accept = hdr_valid_i[port] && (tokens != '0) && (32'(held_q) < RECORDS);
    assign refuse = hdr_valid_i[port] && !accept;
    assign after_take = tokens - TOKEN_W'(accept);
    assign gain = (after_take < burst) && (32'(timer) + 1 >= 32'(period));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        timer_q  <= '0;
        tokens_q <= TOKEN_W'(MAX_BURST);
      end else begin
        if (after_take >= burst) begin
          timer_q  <= '0;
          tokens_q <= after_take;
        end else if (gain) begin
          timer_q  <= '0;
          tokens_q <= after_take + 1'b1;
        end else begin
          timer_q  <= timer + 1'b1;
          tokens_q <= after_take;
        end
      end
    end

    // =========================================================================
    // Record FIFO
    // =========================================================================
    // A record is admitted at its header, which comes with the first frame
    // beat. A second frame beat follows in the next cycle and is kept or
    // dropped by the same decision. Key, metadata and frame beats sit in
    // three FIFOs that the merge reads in that order.
    logic                       open_q;
    logic                       beat_push;
    exc_beat_t                  beat_word;
    logic                       key_full;
    logic                       meta_full;
    logic                       beat_full;
    logic      [ KEY_CNT_W-1:0] key_count;
    logic      [ KEY_CNT_W-1:0] meta_count;
    logic      [BEAT_CNT_W-1:0] beat_count;

    assign beat_push = beat_valid_i[port] && (hdr_valid_i[port] ? accept : open_q);
    assign beat_word = '{
            data: beat_data_i[port],
            keep: beat_keep_i[port],
            last: beat_last_i[port]
        };

    // Keys stay in flops, one cycle from push to head, so that a record can
    // start on the stream the cycle after its header.
    inv_fifo #(
        .DEPTH     (RECORDS),
        .WIDTH     (KEY_W),
        .FLOP_LIMIT(RECORDS * KEY_W)
    ) u_keys (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (accept),
        .wdata_i(hdr_i[port].key),
        .full_o (key_full),
        .pop_i  (key_pop[port]),
        .valid_o(key_head_valid[port]),
        .rdata_o(key_head[port]),
        .count_o(key_count)
    );

    inv_fifo #(
        .DEPTH(RECORDS),
        .WIDTH(EXC_META_W)
    ) u_meta (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (accept),
        .wdata_i(hdr_i[port].meta),
        .full_o (meta_full),
        .pop_i  (meta_pop[port]),
        .valid_o(meta_head_valid[port]),
        .rdata_o(meta_head[port]),
        .count_o(meta_count)
    );

    // The frame beats are read two cycles after the key, which covers the
    // three cycles from push to head of the RAM-backed FIFO.
    inv_fifo #(
        .DEPTH(BEAT_DEPTH),
        .WIDTH($bits(exc_beat_t))
    ) u_beats (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (beat_push),
        .wdata_i(beat_word),
        .full_o (beat_full),
        .pop_i  (beat_pop[port]),
        .valid_o(beat_head_valid[port]),
        .rdata_o(beat_head[port]),
        .count_o(beat_count)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q <= 1'b0;
        held_q <= '0;
      end else begin
        open_q <= accept && !beat_last_i[port];
        held_q <= held_q + HELD_W'(accept) - HELD_W'(record_gone[port]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sent_o[port]    <= 1'b0;
        refused_o[port] <= 1'b0;
      end else begin
        sent_o[port]    <= accept;
        refused_o[port] <= refuse;
      end
    end

    // =========================================================================
    // Assertions
    // =========================================================================
    `INV_ASSERT_NEVER(key_overrun, accept && key_full)
    `INV_ASSERT_NEVER(meta_overrun, accept && meta_full)
    `INV_ASSERT_NEVER(beat_overrun, beat_push && beat_full)
`ifndef SYNTHESIS
    logic in_record_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_record_q <= 1'b0;
      end else if (hdr_valid_i[port] || (beat_valid_i[port] && beat_last_i[port])) begin
        in_record_q <= !(beat_valid_i[port] && beat_last_i[port]);
      end
    end

    `INV_ASSERT(beat_in_record, beat_valid_i[port] |-> hdr_valid_i[port] || in_record_q)
    `INV_ASSERT_NEVER(header_in_record, hdr_valid_i[port] && in_record_q)
    `INV_ASSERT(header_with_beat, hdr_valid_i[port] |-> beat_valid_i[port])
    `INV_ASSERT(beats_back_to_back, beat_valid_i[port] && !beat_last_i[port] |=> beat_valid_i[port])
`endif
    `INV_ASSERT(keys_held, 32'(key_count) <= 32'(held_q))
    `INV_ASSERT(meta_held, 32'(meta_count) <= 32'(held_q))
    `INV_ASSERT(beats_held, 32'(beat_count) <= FRAME_BEATS * (32'(held_q) + 1))
    `INV_ASSERT(held_within_room, 32'(held_q) <= RECORDS)
    `INV_ASSERT(tokens_within_burst, tokens_q <= TOKEN_W'(MAX_BURST))

  end

  // ===========================================================================
  // Round-robin merge of whole records
  // ===========================================================================
  // The merge starts a record from its key alone. The metadata and frame
  // beats follow one a cycle without a gap, because the input brings a
  // record's beats in the cycles of and after its header.
  record_part_e             part_q;
  logic         [SRC_W-1:0] port_q;
  logic         [SRC_W-1:0] last_q;
  logic         [SRC_W-1:0] pick;
  logic         [SRC_W-1:0] sel;
  logic                     src_valid;
  exc_beat_t                src_beat;
  logic                     out_valid_q;
  logic                     out_key_q;
  logic         [SRC_W-1:0] out_port_q;
  exc_beat_t                out_q;
  logic                     advance;
  logic                     take;

  assign pick    = key_head_valid[~last_q] ? ~last_q : last_q;
  assign sel     = (part_q == PART_KEY) ? pick : port_q;
  assign advance = !out_valid_q || m_axis_tready_i;
  assign take    = src_valid && advance;

  always_comb begin
    src_valid     = |key_head_valid;
    src_beat.data = key_head[sel];
    src_beat.keep = '1;
    src_beat.last = 1'b0;
    if (part_q == PART_META) begin
      src_valid     = meta_head_valid[sel];
      src_beat.data = BEAT_W'(meta_head[sel]);
    end else if (part_q == PART_FRAME) begin
      src_valid = beat_head_valid[sel];
      src_beat  = beat_head[sel];
    end
  end

  always_comb begin
    key_pop  = '0;
    meta_pop = '0;
    beat_pop = '0;
    if (take) begin
      key_pop[sel]  = (part_q == PART_KEY);
      meta_pop[sel] = (part_q == PART_META);
      beat_pop[sel] = (part_q == PART_FRAME);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q <= PART_KEY;
      port_q <= '0;
      last_q <= '1;
    end else if (take) begin
      if (part_q == PART_KEY) begin
        part_q <= PART_META;
        port_q <= sel;
        last_q <= sel;
      end else if (part_q == PART_META) begin
        part_q <= PART_FRAME;
      end else if (src_beat.last) begin
        part_q <= PART_KEY;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_key_q   <= 1'b0;
      out_port_q  <= '0;
      out_q       <= '0;
    end else if (advance) begin
      out_valid_q <= take;
      out_key_q   <= take && (part_q == PART_KEY);
      if (take) begin
        out_port_q <= sel;
        out_q      <= src_beat;
      end
    end
  end

  // A record leaves its port's room when the sink takes its key beat. With
  // both buckets at one four-beat record per 8 cycles the stream is full, and
  // holding the room until the last beat would refuse records that have a
  // token.
  always_comb begin
    record_gone = '0;
    record_gone[out_port_q] = out_valid_q && out_key_q && m_axis_tready_i;
  end

  assign m_axis_tvalid_o = out_valid_q;
  assign m_axis_tdata_o  = out_q.data;
  assign m_axis_tkeep_o  = out_q.keep;
  assign m_axis_tlast_o  = out_q.last;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_NEVER(meta_missing, (part_q == PART_META) && !meta_head_valid[sel])
  `INV_ASSERT_NEVER(frame_beat_late, (part_q == PART_FRAME) && !beat_head_valid[sel])
  `INV_ASSERT_KNOWN(exc_valid_known, m_axis_tvalid_o)
  `INV_ASSERT(exc_stable, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                          (m_axis_tdata_o))

endmodule
