// =============================================================================
// inv_pipe_port.sv : key admission and result port of the lookup variant
// =============================================================================

`include "inv_assert.svh"

module inv_pipe_port
  import inv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic lookup_ready_i,
    input logic age_ready_i,
    output logic tables_ready_o,
    input logic [3:0] reserve_i,

    // key port
    input  logic             key_valid_i,
    output logic             key_ready_o,
    input  logic [LEN_W-1:0] key_len_i,
    output logic             key_accept_o,

    // lookup result
    input logic                        result_valid_i,
    input logic                        result_hit_i,
    input logic        [RULE_ID_W-1:0] result_rule_id_i,
    input logic        [   PRIO_W-1:0] result_prio_i,
    input inv_action_t                 result_action_i,
    input logic        [   META_W-1:0] result_meta_i,

    // result port
    output logic                        res_valid_o,
    output logic                        res_hit_o,
    output logic        [RULE_ID_W-1:0] res_rule_id_o,
    output logic        [   PRIO_W-1:0] res_prio_o,
    output inv_action_t                 res_action_o,
    output logic        [   META_W-1:0] res_meta_o,

    // frame ops and counters
    output logic          fop_valid_o,
    output inv_fop_t      fop_o,
    input  logic          fop_full_i,
    output inv_port_cnt_t cnt_o
);

  // frame ops owed to the stats unit: every key in the lookup pipeline and
  // the output register, plus the queue ahead of inv_stats
  localparam int unsigned FOP_DEPTH = 32;
  localparam int unsigned FOP_W = $bits(inv_fop_t);
  localparam int unsigned OWED_W = $clog2(FOP_DEPTH + 1);
  localparam int unsigned FIFO_CNT_W = $clog2(FOP_DEPTH + 3) + 1;

  // ===========================================================================
  // Tables ready
  // ===========================================================================
  logic tables_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tables_ready_q <= 1'b0;
    end else begin
      tables_ready_q <= lookup_ready_i && age_ready_i;
    end
  end

  assign tables_ready_o = tables_ready_q;

  // ===========================================================================
  // Key admission
  // ===========================================================================
  // One cycle in cfg.reserve is left without a key for updates. The key is
  // also held back while the frame ops owed to inv_stats could overflow
  // their queue, because a result cannot wait and a lost op would never
  // retire.
  logic [       3:0] reserve_phase_q;
  logic              reserved;
  logic [OWED_W-1:0] owed_q;
  logic              key_accept;
  logic              fop_send;

  assign reserved     = (reserve_i != '0) && (reserve_phase_q == reserve_i - 1'b1);
  assign key_ready_o  = tables_ready_q && !reserved && (32'(owed_q) < FOP_DEPTH);
  assign key_accept   = key_valid_i && key_ready_o;
  assign key_accept_o = key_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_phase_q <= '0;
    end else if ((reserve_i == '0) || (reserve_phase_q >= reserve_i - 1'b1)) begin
      reserve_phase_q <= '0;
    end else begin
      reserve_phase_q <= reserve_phase_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OWED_W'(key_accept) - OWED_W'(fop_send);
    end
  end

  // key length, alongside the lookup pipeline
  logic [LOOKUP_LATENCY-1:0][LEN_W-1:0] len_q;

  always_ff @(posedge clk_i) begin
    len_q[0] <= key_len_i;
    for (int unsigned stage = 1; stage < LOOKUP_LATENCY; stage++) begin
      len_q[stage] <= len_q[stage-1];
    end
  end

  // ===========================================================================
  // Result outputs
  // ===========================================================================
  logic                        res_valid_q;
  logic                        res_hit_q;
  logic        [RULE_ID_W-1:0] res_rule_id_q;
  logic        [   PRIO_W-1:0] res_prio_q;
  inv_action_t                 res_action_q;
  logic        [   META_W-1:0] res_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else begin
      res_valid_q <= result_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_valid_i) begin
      res_hit_q     <= result_hit_i;
      res_rule_id_q <= result_rule_id_i;
      res_prio_q    <= result_prio_i;
      res_action_q  <= result_action_i;
      res_meta_q    <= result_meta_i;
    end
  end

  assign res_valid_o   = res_valid_q;
  assign res_hit_o     = res_hit_q;
  assign res_rule_id_o = res_rule_id_q;
  assign res_prio_o    = res_prio_q;
  assign res_action_o  = res_action_q;
  assign res_meta_o    = res_meta_q;

  // ===========================================================================
  // Frame op queue
  // ===========================================================================
  inv_fop_t                  fop;
  logic                      fop_queue_full;
  logic                      fop_queue_valid;
  logic     [     FOP_W-1:0] fop_queue_bits;
  logic     [FIFO_CNT_W-1:0] fop_queue_count;

  assign fop = '{
          kind: result_hit_i ? FOP_HIT : FOP_MISS,
          rule_id: result_rule_id_i,
          bytes: len_q[LOOKUP_LATENCY-1]
      };

  inv_fifo #(
      .DEPTH(FOP_DEPTH),
      .WIDTH(FOP_W)
  ) u_fop_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (result_valid_i),
      .wdata_i(FOP_W'(fop)),
      .full_o (fop_queue_full),
      .pop_i  (fop_send),
      .valid_o(fop_queue_valid),
      .rdata_o(fop_queue_bits),
      .count_o(fop_queue_count)
  );

  assign fop_send    = fop_queue_valid && !fop_full_i;
  assign fop_valid_o = fop_send;
  assign fop_o       = inv_fop_t'(fop_queue_bits);

  // ===========================================================================
  // Counters
  // ===========================================================================
  inv_port_cnt_t cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      cnt_q          <= '0;
      cnt_q.frame_in <= key_accept;
      cnt_q.bytes_in <= key_accept ? key_len_i : '0;
      cnt_q.hit      <= res_valid_q && res_hit_q;
      cnt_q.miss     <= res_valid_q && !res_hit_q;
    end
  end

  assign cnt_o = cnt_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_INIT(fop_queue_covers_pipeline, FOP_DEPTH > LOOKUP_LATENCY + 1)

  `INV_ASSERT_NEVER(fop_queue_overflow, result_valid_i && fop_queue_full)
`ifndef SYNTHESIS
  // The byte count of a frame op comes from len_q, so every result must
  // come exactly LOOKUP_LATENCY cycles after its key.
  logic [LOOKUP_LATENCY-1:0] accept_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_pipe_q <= '0;
    end else begin
      accept_pipe_q <= {accept_pipe_q[LOOKUP_LATENCY-2:0], key_accept};
    end
  end

  `INV_ASSERT(result_after_latency, result_valid_i == accept_pipe_q[LOOKUP_LATENCY-1])
`endif
  `INV_ASSERT(owed_covers_queue, 32'(fop_queue_count) <= 32'(owed_q))
  `INV_ASSERT(owed_in_range, 32'(owed_q) <= FOP_DEPTH)
  `INV_ASSERT_NEVER(key_before_ready, key_accept && !tables_ready_q)
  `INV_ASSERT_KNOWN(key_ready_known, key_ready_o)
  `INV_ASSERT_KNOWN(res_valid_known, res_valid_o)

endmodule
