// =============================================================================
// inv_ingress.sv : per-port frame capture, ingress drops and key
// =============================================================================

`include "inv_assert.svh"

module inv_ingress #(
    parameter logic [inv_pkg::SRC_W-1:0] PORT = '0
) (
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    input  logic                                                              enable_i,
    input  logic                                                              s_axis_tvalid_i,
    input  logic                            [            inv_pkg::BEAT_W-1:0] s_axis_tdata_i,
    input  logic                            [            inv_pkg::KEEP_W-1:0] s_axis_tkeep_i,
    input  logic                                                              s_axis_tlast_i,
    input  logic                                                              s_axis_tuser_i,
    input  inv_parse_pkg::inv_parse_graph_t [inv_parse_pkg::GRAPH_COPIES-1:0] graph_i,
    input  logic                                                              graph_copy_i,
    output logic                            [inv_parse_pkg::GRAPH_COPIES-1:0] graph_busy_o,
    output logic                                                              beat_valid_o,
    output inv_pkg::inv_beat_t                                                beat_o,
    output logic                                                              key_valid_o,
    output inv_pkg::inv_key_req_t                                             key_o,
    output inv_pkg::inv_port_cnt_t                                            cnt_o
);

  import inv_pkg::*;

  localparam int unsigned LANE_W = $clog2(KEEP_W);
  localparam int unsigned BEAT_LEN_W = LANE_W + 1;
  // byte counts stop at the end of the beat that passes the maximum frame
  localparam int unsigned LEN_LIMIT = MAX_FRAME_BYTES + KEEP_W;
  localparam int unsigned BEAT_IDX_W = $clog2(LEN_LIMIT / KEEP_W + 1);
  localparam int unsigned RAW_LEN_W = BEAT_IDX_W + LANE_W + 1;

  localparam logic [BEAT_IDX_W-1:0] IDX_SATURATED = '1;

  // Byte count of a contiguous tkeep. Each count bit is an OR of edge
  // detections, which is shallower than a 64-input adder tree.
  function automatic logic [BEAT_LEN_W-1:0] keep_bytes(input logic [KEEP_W-1:0] keep);
    logic [BEAT_LEN_W-1:0] count;
    count         = '0;
    count[LANE_W] = keep[KEEP_W-1];
    for (int unsigned bit_idx = 0; bit_idx < LANE_W; bit_idx++) begin
      for (int unsigned step = 1; step * (1 << bit_idx) < KEEP_W; step += 2) begin
        count[bit_idx] = count[bit_idx] | (keep[step*(1<<bit_idx)-1] &
                                           ~keep[(step+1)*(1<<bit_idx)-1]);
      end
    end
    return count;
  endfunction

  // ===========================================================================
  // Input register
  // ===========================================================================
  logic              rx_valid_q;
  logic              rx_enable_q;
  logic              rx_last_q;
  logic              rx_error_q;
  logic              rx_copy_q;
  logic [BEAT_W-1:0] rx_data_q;
  logic [KEEP_W-1:0] rx_keep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q  <= 1'b0;
      rx_enable_q <= 1'b0;
      rx_last_q   <= 1'b0;
      rx_error_q  <= 1'b0;
      rx_copy_q   <= 1'b0;
    end else begin
      rx_valid_q <= s_axis_tvalid_i;
      if (s_axis_tvalid_i) begin
        rx_copy_q   <= graph_copy_i;
        rx_enable_q <= enable_i;
        rx_last_q   <= s_axis_tlast_i;
        rx_error_q  <= s_axis_tlast_i && s_axis_tuser_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_axis_tvalid_i) begin
      rx_data_q <= s_axis_tdata_i;
      rx_keep_q <= s_axis_tkeep_i;
    end
  end

  // ===========================================================================
  // Frame length so far
  // ===========================================================================
  logic [BEAT_IDX_W-1:0] beat_idx_q;
  logic [BEAT_IDX_W-1:0] beat_idx_d;
  logic [BEAT_LEN_W-1:0] beat_len;
  logic [ RAW_LEN_W-1:0] frame_len_raw;
  logic [     LEN_W-1:0] frame_len;
  logic                  runt;
  logic                  oversize;

  assign beat_len = keep_bytes(rx_keep_q);
  assign frame_len_raw = {1'b0, beat_idx_q, {LANE_W{1'b0}}} + RAW_LEN_W'(beat_len);
  assign frame_len     = (frame_len_raw > RAW_LEN_W'(LEN_LIMIT)) ? LEN_W'(LEN_LIMIT)
                                                                  : LEN_W'(frame_len_raw);
  assign runt = frame_len_raw < RAW_LEN_W'(MIN_FRAME_BYTES);
  assign oversize = frame_len_raw > RAW_LEN_W'(MAX_FRAME_BYTES);

  always_comb begin
    beat_idx_d = beat_idx_q;
    if (rx_valid_q) begin
      if (rx_last_q) begin
        beat_idx_d = '0;
      end else if (beat_idx_q != IDX_SATURATED) begin
        beat_idx_d = beat_idx_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Frame state
  // ===========================================================================
  typedef enum logic [1:0] {
    RX_RESYNC,
    RX_START,
    RX_WRITE,
    RX_SKIP
  } rx_state_e;

  rx_state_e                rx_state_q;
  rx_state_e                rx_state_d;
  inv_in_drop_e             skip_drop_q;
  inv_in_drop_e             skip_drop_d;
  logic         [SEQ_W-1:0] next_seq_q;
  logic         [SEQ_W-1:0] next_seq_d;
  logic         [SEQ_W-1:0] frame_seq_q;
  logic         [SEQ_W-1:0] frame_seq_d;

  logic                     wr_valid;
  logic                     wr_first;
  logic                     wr_last;
  logic         [SEQ_W-1:0] wr_seq;
  inv_in_drop_e             wr_drop;
  logic                     end_count;
  inv_in_drop_e             end_drop;

  always_comb begin
    rx_state_d  = rx_state_q;
    skip_drop_d = skip_drop_q;
    next_seq_d  = next_seq_q;
    frame_seq_d = frame_seq_q;
    wr_valid    = 1'b0;
    wr_first    = 1'b0;
    wr_last     = rx_last_q;
    wr_seq      = frame_seq_q;
    wr_drop     = DROP_NONE;
    end_count   = 1'b0;
    end_drop    = DROP_NONE;

    if (rx_valid_q) begin
      unique case (rx_state_q)
        RX_RESYNC: begin
          if (rx_last_q) begin
            rx_state_d = RX_START;
          end
        end

        RX_START: begin
          if (!rx_enable_q) begin
            skip_drop_d = DROP_NOT_READY;
            end_count   = rx_last_q;
            end_drop    = DROP_NOT_READY;
            rx_state_d  = rx_last_q ? RX_START : RX_SKIP;
          end else if (rx_last_q && (rx_error_q || runt)) begin
            // one-beat runt or errored frame: dropped here, never written
            end_count = 1'b1;
            end_drop  = rx_error_q ? DROP_MAC_ERR : DROP_RUNT;
          end else begin
            wr_valid    = 1'b1;
            wr_first    = 1'b1;
            wr_seq      = next_seq_q;
            frame_seq_d = next_seq_q;
            next_seq_d  = next_seq_q + 1'b1;
            end_count   = rx_last_q;
            rx_state_d  = rx_last_q ? RX_START : RX_WRITE;
          end
        end

        RX_WRITE: begin
          wr_valid = 1'b1;
          if (oversize) begin
            wr_last     = 1'b1;
            wr_drop     = DROP_OVERSIZE;
            skip_drop_d = DROP_OVERSIZE;
            end_count   = rx_last_q;
            end_drop    = DROP_OVERSIZE;
            rx_state_d  = rx_last_q ? RX_START : RX_SKIP;
          end else if (rx_last_q) begin
            wr_drop    = rx_error_q ? DROP_MAC_ERR : DROP_NONE;
            end_count  = 1'b1;
            end_drop   = wr_drop;
            rx_state_d = RX_START;
          end
        end

        RX_SKIP: begin
          end_count = rx_last_q;
          end_drop  = skip_drop_q;
          if (rx_last_q) begin
            rx_state_d = RX_START;
          end
        end

      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_state_q  <= RX_RESYNC;
      skip_drop_q <= DROP_NONE;
      beat_idx_q  <= '0;
      next_seq_q  <= '0;
      frame_seq_q <= '0;
    end else begin
      rx_state_q  <= rx_state_d;
      skip_drop_q <= skip_drop_d;
      beat_idx_q  <= beat_idx_d;
      next_seq_q  <= next_seq_d;
      frame_seq_q <= frame_seq_d;
    end
  end

  // ===========================================================================
  // Delay-line beat and counters
  // ===========================================================================
  logic                       beat_valid_q;
  logic                       beat_first_q;
  logic                       beat_last_q;
  logic          [ SEQ_W-1:0] beat_seq_q;
  inv_in_drop_e               beat_drop_q;
  logic          [BEAT_W-1:0] beat_data_q;
  logic          [KEEP_W-1:0] beat_keep_q;
  inv_port_cnt_t              cnt_d;
  inv_port_cnt_t              cnt_q;

  always_comb begin
    cnt_d                = '0;
    cnt_d.frame_in       = end_count;
    cnt_d.bytes_in       = end_count ? frame_len : '0;
    cnt_d.drop_runt      = end_count && (end_drop == DROP_RUNT);
    cnt_d.drop_mac_err   = end_count && (end_drop == DROP_MAC_ERR);
    cnt_d.drop_oversize  = end_count && (end_drop == DROP_OVERSIZE);
    cnt_d.drop_not_ready = end_count && (end_drop == DROP_NOT_READY);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_first_q <= 1'b0;
      beat_last_q  <= 1'b0;
      beat_seq_q   <= '0;
      beat_drop_q  <= DROP_NONE;
      cnt_q        <= '0;
    end else begin
      beat_valid_q <= wr_valid;
      if (wr_valid) begin
        beat_first_q <= wr_first;
        beat_last_q  <= wr_last;
        beat_seq_q   <= wr_seq;
        beat_drop_q  <= wr_drop;
      end
      cnt_q <= cnt_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid) begin
      beat_data_q <= rx_data_q;
      beat_keep_q <= rx_keep_q;
    end
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_o.data  = beat_data_q;
  assign beat_o.keep  = beat_keep_q;
  assign beat_o.first = beat_first_q;
  assign beat_o.last  = beat_last_q;
  assign beat_o.seq   = beat_seq_q;
  assign beat_o.drop  = beat_drop_q;
  assign cnt_o        = cnt_q;

  // ===========================================================================
  // Parser
  // ===========================================================================
  // Stage 1 runs on the written first beat in the rx register, and later
  // beats of the frame reach the stages holding it from the same register.
  logic [inv_parse_pkg::WINDOW_BEATS-1:0] beat_slot;

  always_comb begin
    for (int unsigned slot = 0; slot < inv_parse_pkg::WINDOW_BEATS; slot++) begin
      beat_slot[slot] = beat_idx_q == BEAT_IDX_W'(slot);
    end
  end

  inv_parser #(
      .PORT(PORT)
  ) u_parser (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .beat_valid_i     (wr_valid),
      .beat_first_i     (wr_first),
      .beat_last_i      (wr_last),
      .beat_slot_i      (beat_slot),
      .beat_data_i      (rx_data_q),
      .beat_keep_i      (rx_keep_q),
      .beat_length_i    (frame_len),
      .seq_i            (wr_seq),
      .copy_i           (rx_copy_q),
      .graph_i          (graph_i),
      .copy_next_valid_i(s_axis_tvalid_i),
      .copy_next_i      (graph_copy_i),
      .busy_o           (graph_busy_o),
      .key_valid_o      (key_valid_o),
      .key_o            (key_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT(rx_keep_contiguous,
              s_axis_tvalid_i |-> ((s_axis_tkeep_i & (s_axis_tkeep_i + 1'b1)) == '0))
  `INV_ASSERT(rx_keep_nonzero, s_axis_tvalid_i |-> s_axis_tkeep_i[0])
  `INV_ASSERT(rx_keep_full, s_axis_tvalid_i && !s_axis_tlast_i |-> (&s_axis_tkeep_i))
  `INV_ASSERT_KNOWN(rx_valid_known, s_axis_tvalid_i)
  `INV_ASSERT_KNOWN(beat_valid_known, beat_valid_o)
  `INV_ASSERT_KNOWN(key_valid_known, key_valid_o)
  `INV_ASSERT(drop_on_last, beat_valid_o && (beat_o.drop != DROP_NONE) |-> beat_o.last)
  `INV_ASSERT(count_one_reason, $onehot0({cnt_o.drop_runt, cnt_o.drop_mac_err, cnt_o.drop_oversize,
                                          cnt_o.drop_not_ready}))

`ifndef SYNTHESIS
  // written frames and their keys, in sequence order
  logic             beat_in_frame_q;
  logic [SEQ_W-1:0] key_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_in_frame_q <= 1'b0;
      key_seq_q       <= '0;
    end else begin
      if (beat_valid_o) begin
        beat_in_frame_q <= !beat_o.last;
      end
      if (key_valid_o) begin
        key_seq_q <= key_seq_q + 1'b1;
      end
    end
  end

  `INV_ASSERT(beat_framing, beat_valid_o |-> (beat_o.first == !beat_in_frame_q))
  `INV_ASSERT(key_in_order, key_valid_o |-> (key_o.seq == key_seq_q))
`endif

endmodule
