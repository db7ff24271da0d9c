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
  localparam int unsigned RECORD_BEATS = 2 * RECORDS;
  localparam int unsigned MAX_BURST = 8;
  localparam int unsigned TOKEN_W = 4;
  localparam int unsigned HELD_W = 4;
  localparam int unsigned HDR_W = $bits(inv_exc_hdr_t);
  // push to head of the RAM-backed beat FIFO
  localparam int unsigned BEAT_FIFO_LAT = 3;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
  } exc_beat_t;

  // merge side, per port
  logic         [NUM_PORTS-1:0] hdr_head_valid;
  inv_exc_hdr_t [NUM_PORTS-1:0] hdr_head;
  logic         [NUM_PORTS-1:0] hdr_pop;
  logic         [NUM_PORTS-1:0] beat_head_valid;
  exc_beat_t    [NUM_PORTS-1:0] beat_head;
  logic         [NUM_PORTS-1:0] beat_pop;
  logic         [NUM_PORTS-1:0] ready_records;
  logic         [NUM_PORTS-1:0] record_done;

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
    // A record is admitted at its header. Its beats follow, possibly in the
    // same cycle, and are kept or dropped by that decision.
    logic                                   open_q;
    logic                                   keep_beat;
    logic                                   beat_push;
    exc_beat_t                              beat_word;
    logic                                   hdr_full;
    logic                                   beat_full;
    logic      [     $clog2(RECORDS + 3):0] hdr_count;
    logic      [$clog2(RECORD_BEATS + 3):0] beat_count;
    logic      [         BEAT_FIFO_LAT-1:0] complete_q;
    logic      [                HELD_W-1:0] ready_q;

    assign keep_beat = hdr_valid_i[port] ? accept : open_q;
    assign beat_push = beat_valid_i[port] && keep_beat;
    assign beat_word = '{
            data: beat_data_i[port],
            keep: beat_keep_i[port],
            last: beat_last_i[port]
        };

    inv_fifo #(
        .DEPTH(RECORDS),
        .WIDTH(HDR_W)
    ) u_hdr (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (accept),
        .wdata_i(hdr_i[port]),
        .full_o (hdr_full),
        .pop_i  (hdr_pop[port]),
        .valid_o(hdr_head_valid[port]),
        .rdata_o(hdr_head[port]),
        .count_o(hdr_count)
    );

    inv_fifo #(
        .DEPTH(RECORD_BEATS),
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

    // A record is offered to the merge once its last beat has reached the
    // FIFO head side, so the stream never waits inside a record.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q     <= 1'b0;
        held_q     <= '0;
        complete_q <= '0;
        ready_q    <= '0;
      end else begin
        if (hdr_valid_i[port]) begin
          open_q <= accept;
        end
        held_q     <= held_q + HELD_W'(accept) - HELD_W'(record_done[port]);
        complete_q <= {complete_q[BEAT_FIFO_LAT-2:0], beat_push && beat_last_i[port]};
        ready_q    <= ready_q + HELD_W'(complete_q[BEAT_FIFO_LAT-1]) - HELD_W'(record_done[port]);
      end
    end

    assign ready_records[port] = (ready_q != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sent_o[port]    <= 1'b0;
        refused_o[port] <= 1'b0;
      end else begin
        sent_o[port]    <= accept;
        refused_o[port] <= refuse;
      end
    end

    `INV_ASSERT_NEVER(hdr_overrun, accept && hdr_full)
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
`endif
    `INV_ASSERT(headers_held, 32'(hdr_count) <= 32'(held_q))
    `INV_ASSERT(beats_held, 32'(beat_count) <= 2 * 32'(held_q))
    `INV_ASSERT(tokens_within_burst, tokens_q <= TOKEN_W'(MAX_BURST))

  end

  // ===========================================================================
  // Round-robin merge of whole records
  // ===========================================================================
  logic                  busy_q;
  logic                  header_done_q;
  logic      [SRC_W-1:0] port_q;
  logic      [SRC_W-1:0] last_q;
  logic      [SRC_W-1:0] pick;
  logic      [SRC_W-1:0] sel;
  logic                  src_valid;
  exc_beat_t             src_beat;
  logic                  out_valid_q;
  exc_beat_t             out_q;
  logic                  advance;
  logic                  take;

  assign pick      = ready_records[~last_q] ? ~last_q : last_q;
  assign sel       = busy_q ? port_q : pick;
  assign src_valid = busy_q ? (header_done_q ? beat_head_valid[sel] : 1'b1) : |ready_records;
  assign advance   = !out_valid_q || m_axis_tready_i;
  assign take      = src_valid && advance;

  always_comb begin
    if (!header_done_q) begin
      src_beat.data = BEAT_W'(hdr_head[sel]);
      src_beat.keep = '1;
      src_beat.last = 1'b0;
    end else begin
      src_beat = beat_head[sel];
    end
  end

  always_comb begin
    hdr_pop     = '0;
    beat_pop    = '0;
    record_done = '0;
    if (take) begin
      if (!header_done_q) begin
        hdr_pop[sel] = 1'b1;
      end else begin
        beat_pop[sel]    = 1'b1;
        record_done[sel] = beat_head[sel].last;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      header_done_q <= 1'b0;
      port_q        <= '0;
      last_q        <= '1;
    end else if (take) begin
      if (!header_done_q) begin
        busy_q        <= 1'b1;
        header_done_q <= 1'b1;
        port_q        <= sel;
      end else if (src_beat.last) begin
        busy_q        <= 1'b0;
        header_done_q <= 1'b0;
        last_q        <= sel;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else if (advance) begin
      out_valid_q <= take;
      if (take) begin
        out_q <= src_beat;
      end
    end
  end

  assign m_axis_tvalid_o = out_valid_q;
  assign m_axis_tdata_o  = out_q.data;
  assign m_axis_tkeep_o  = out_q.keep;
  assign m_axis_tlast_o  = out_q.last;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_NEVER(header_missing, take && !header_done_q && !hdr_head_valid[sel])
  `INV_ASSERT_KNOWN(exc_valid_known, m_axis_tvalid_o)
  `INV_ASSERT(exc_stable, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                          (m_axis_tdata_o))

endmodule
