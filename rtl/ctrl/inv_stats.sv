// =============================================================================
// inv_stats.sv : per-rule packet, byte and hit counters
// =============================================================================

`include "inv_assert.svh"

module inv_stats
  import inv_pkg::*;
#(
    parameter  int unsigned RULE_IDS = 33280,
    parameter  int unsigned NUM_SRCS = 2,
    parameter  int unsigned COUNT_W  = CNT_W,
    localparam int unsigned ADDR_W   = inv_pkg::clog2_min1(RULE_IDS)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic     [ NUM_SRCS-1:0] fop_valid_i,
    input  inv_fop_t [ NUM_SRCS-1:0] fop_i,
    output logic     [ NUM_SRCS-1:0] fop_full_o,
    output logic     [ NUM_SRCS-1:0] retire_o,
    input  logic                     host_valid_i,
    input  inv_hop_t                 host_i,
    output logic                     host_ready_o,
    output logic                     host_rsp_valid_o,
    output logic     [    CNT_W-1:0] host_packets_o,
    output logic     [    CNT_W-1:0] host_bytes_o,
    input  logic                     scan_valid_i,
    input  logic     [RULE_ID_W-1:0] scan_rule_i,
    output logic                     scan_ready_o,
    output logic                     scan_rsp_valid_o,
    output logic                     scan_hit_o
);

  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned FOP_DEPTH = 4;
  localparam int unsigned SIDE_DEPTH = 4;
  // issue to retire: read in t+1, write in t+6, retire pulse in t+7
  localparam int unsigned RETIRE_LAT = 7;
  localparam int unsigned HALF_W = COUNT_W / 2;
  localparam int unsigned COUNTER_W = 2 * COUNT_W + 1;
  localparam int unsigned FOP_W = $bits(inv_fop_t);
  localparam int unsigned FIFO_CNT_W = $clog2(SIDE_DEPTH + 3) + 1;
  localparam int unsigned FOP_CNT_W = $clog2(FOP_DEPTH + 3) + 1;
  localparam int unsigned SIDE_CNT_W = $clog2(SIDE_DEPTH + 1);
  // hits a lane issues in a row before a waiting side op takes its slot
  localparam int unsigned HIT_RUN = 3;
  localparam int unsigned RUN_W = $clog2(HIT_RUN + 1);

  typedef struct packed {
    logic [COUNT_W-1:0] packets;
    logic [COUNT_W-1:0] bytes;
    logic               hit;
  } row_t;

  // host ops and scans, queued for both lanes
  typedef struct packed {
    logic              clear_count;
    logic              clear_hit;
    logic [ADDR_W-1:0] rule;
  } side_op_t;

  localparam int unsigned SIDE_W = $bits(side_op_t);

  // ===========================================================================
  // Ready after reset, lane phase
  // ===========================================================================

  logic                 alive_q;
  logic                 phase_q;
  logic [NUM_LANES-1:0] lane_slot;
  logic [NUM_LANES-1:0] lane_force;
  logic [NUM_LANES-1:0] lane_frame_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
      phase_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      phase_q <= !phase_q;
    end
  end

  // Lane 1 runs one cycle behind lane 0. A single source feeding the lanes
  // alternately can then issue an op on every cycle.
  assign lane_slot[0] = !phase_q;
  assign lane_slot[1] = phase_q;

  // A lane slot is open to a hit unless a side op has waited out a run of
  // HIT_RUN hits in that lane. This bounds the wait of a side op under any
  // frame load and leaves hits three slots in four.
  assign lane_frame_open = lane_slot & ~lane_force;

  // ===========================================================================
  // Frame op FIFOs, one per source
  // ===========================================================================

  logic     [NUM_SRCS-1:0] fop_fifo_full;
  logic     [NUM_SRCS-1:0] fop_head_valid;
  inv_fop_t [NUM_SRCS-1:0] fop_head;
  logic     [NUM_SRCS-1:0] fop_pop;
  logic     [NUM_SRCS-1:0] fop_head_hit;
  logic     [NUM_SRCS-1:0] fop_head_lane;
  logic                    toggle_q;

  for (genvar src = 0; src < NUM_SRCS; src++) begin : g_src
    logic [    FOP_W-1:0] head_bits;
    logic [FOP_CNT_W-1:0] fop_count;

    inv_fifo #(
        .DEPTH(FOP_DEPTH),
        .WIDTH(FOP_W)
    ) u_fop_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (fop_valid_i[src] && alive_q),
        .wdata_i(FOP_W'(fop_i[src])),
        .full_o (fop_fifo_full[src]),
        .pop_i  (fop_pop[src]),
        .valid_o(fop_head_valid[src]),
        .rdata_o(head_bits),
        .count_o(fop_count)
    );

    assign fop_head[src] = inv_fop_t'(head_bits);
    assign fop_head_hit[src] = fop_head_valid[src] && (fop_head[src].kind == FOP_HIT);
    // the lane is the source, or the toggle with a single source
    assign fop_head_lane[src] = (NUM_SRCS == 1) ? toggle_q : 1'(src);
    // misses and discards leave at once, hits in an open slot of their lane
    assign fop_pop[src] = fop_head_valid[src]
                       && (!fop_head_hit[src] || lane_frame_open[fop_head_lane[src]]);
    assign fop_full_o[src] = fop_fifo_full[src] || !alive_q;

    `INV_ASSERT_NEVER(stats_fop_push_full, fop_valid_i[src] && fop_full_o[src])
    `INV_ASSERT(stats_fop_count, 32'(fop_count) <= FOP_DEPTH)
    `INV_ASSERT(
        stats_fop_rule_in_range,
        (fop_valid_i[src] && (fop_i[src].kind == FOP_HIT)) |-> (32'(fop_i[src].rule_id) < RULE_IDS))
  end

  // A hit waiting on a lane whose slot goes to a side op moves to the other
  // lane, so a forced slot costs a single source one cycle, not two.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      toggle_q <= 1'b0;
    end else if (fop_head_hit[0] && lane_slot[toggle_q]) begin
      toggle_q <= !toggle_q;
    end
  end

  // ===========================================================================
  // Retire, in order per source after the write-back
  // ===========================================================================

  logic [NUM_SRCS-1:0][RETIRE_LAT-1:0] retire_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_pipe_q <= '0;
    end else begin
      for (int unsigned src = 0; src < NUM_SRCS; src++) begin
        retire_pipe_q[src] <= {retire_pipe_q[src][RETIRE_LAT-2:0], fop_pop[src]};
      end
    end
  end

  for (genvar src = 0; src < NUM_SRCS; src++) begin : g_retire
    assign retire_o[src] = retire_pipe_q[src][RETIRE_LAT-1];
  end

  // ===========================================================================
  // Host op and scan intake
  // ===========================================================================

  logic                      side_room;
  logic                      side_push;
  side_op_t                  side_op;
  logic                      side_scan;
  logic                      join_pop;
  logic     [SIDE_CNT_W-1:0] side_count_q;
  logic                      scan_held_q;
  logic     [    ADDR_W-1:0] scan_held_rule_q;
  logic                      intake_open;
  logic                      scan_collide;
  logic     [    ADDR_W-1:0] scan_rule;

  // Host ops win over scans. The age scanner runs for long stretches and a
  // command waits on its host op. A scan offered beside a host op is held
  // for one cycle and goes first, so that neither ready depends on the other
  // side's valid, which arrives late through the control unit.
  assign side_room    = alive_q && (32'(side_count_q) < SIDE_DEPTH);
  assign intake_open  = side_room && !scan_held_q;
  assign host_ready_o = intake_open;
  assign scan_ready_o = intake_open;
  assign scan_collide = intake_open && host_valid_i && scan_valid_i;
  assign side_push    = scan_held_q ? side_room : (intake_open && (host_valid_i || scan_valid_i));
  assign scan_rule    = scan_held_q ? scan_held_rule_q : scan_rule_i[ADDR_W-1:0];

  always_comb begin
    side_op   = '0;
    side_scan = 1'b0;
    if (host_valid_i && !scan_held_q) begin
      side_op.rule        = host_i.rule_id[ADDR_W-1:0];
      side_op.clear_count = (host_i.kind == HOP_READ_CLEAR) || (host_i.kind == HOP_CLEAR);
      side_op.clear_hit   = (host_i.kind == HOP_CLEAR);
    end else begin
      side_op.rule      = scan_rule;
      side_scan         = 1'b1;
      side_op.clear_hit = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_held_q <= 1'b0;
    end else if (scan_held_q) begin
      scan_held_q <= !side_room;
    end else begin
      scan_held_q <= scan_collide;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan_collide) begin
      scan_held_rule_q <= scan_rule_i[ADDR_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_count_q <= '0;
    end else begin
      side_count_q <= side_count_q + SIDE_CNT_W'(side_push) - SIDE_CNT_W'(join_pop);
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic [NUM_LANES-1:0]             frame_want;
  logic [NUM_LANES-1:0][ADDR_W-1:0] frame_rule;
  logic [NUM_LANES-1:0][ LEN_W-1:0] frame_bytes;
  logic [NUM_LANES-1:0]             result_head_valid;
  row_t [NUM_LANES-1:0]             result_head;
  logic                             kind_head_valid;
  logic                             kind_head_scan;

  always_comb begin
    frame_want  = '0;
    frame_rule  = '0;
    frame_bytes = '0;
    for (int unsigned src = 0; src < NUM_SRCS; src++) begin
      if (fop_head_hit[src]) begin
        frame_want[fop_head_lane[src]]  = 1'b1;
        frame_rule[fop_head_lane[src]]  = fop_head[src].rule_id[ADDR_W-1:0];
        frame_bytes[fop_head_lane[src]] = fop_head[src].bytes;
      end
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic                      side_valid;
    logic     [     RUN_W-1:0] run_q;
    logic     [    SIDE_W-1:0] side_bits;
    side_op_t                  side_head;
    logic     [FIFO_CNT_W-1:0] side_fifo_count;
    logic                      side_fifo_full;
    logic                      frame_issue;
    logic                      side_issue;
    logic                      ram_req;
    logic                      ram_we;
    logic     [    ADDR_W-1:0] ram_addr;
    logic     [ COUNTER_W-1:0] ram_wdata;
    logic     [ COUNTER_W-1:0] ram_rdata;
    logic                      result_valid;
    logic     [ COUNTER_W-1:0] result;
    logic     [ COUNTER_W-1:0] result_bits;
    logic     [FIFO_CNT_W-1:0] result_count;
    logic                      result_full;

    inv_fifo #(
        .DEPTH(SIDE_DEPTH),
        .WIDTH(SIDE_W)
    ) u_side_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (side_push),
        .wdata_i(SIDE_W'(side_op)),
        .full_o (side_fifo_full),
        .pop_i  (side_issue),
        .valid_o(side_valid),
        .rdata_o(side_bits),
        .count_o(side_fifo_count)
    );

    assign side_head = side_op_t'(side_bits);

    // frame ops first, side ops take the slots left and every forced slot
    assign lane_force[lane] = side_valid && (32'(run_q) == HIT_RUN);
    assign frame_issue = lane_frame_open[lane] && frame_want[lane];
    assign side_issue = lane_slot[lane] && side_valid && (!frame_want[lane] || lane_force[lane]);

    // hits issued since the last side op, saturating
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        run_q <= '0;
      end else if (side_issue) begin
        run_q <= '0;
      end else if (frame_issue && (32'(run_q) < HIT_RUN)) begin
        run_q <= run_q + 1'b1;
      end
    end

    inv_stats_lane #(
        .RULE_IDS(RULE_IDS),
        .COUNT_W (COUNT_W)
    ) u_lane (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .issue_valid_i      (frame_issue || side_issue),
        .issue_add_i        (frame_issue),
        .issue_clear_count_i(side_issue && side_head.clear_count),
        .issue_clear_hit_i  (side_issue && side_head.clear_hit),
        .issue_respond_i    (side_issue),
        .issue_rule_i       (frame_issue ? frame_rule[lane] : side_head.rule),
        .issue_bytes_i      (frame_issue ? frame_bytes[lane] : '0),
        .ram_req_o          (ram_req),
        .ram_we_o           (ram_we),
        .ram_addr_o         (ram_addr),
        .ram_wdata_o        (ram_wdata),
        .ram_rdata_i        (ram_rdata),
        .result_valid_o     (result_valid),
        .result_o           (result)
    );

    inv_ram_sp #(
        .DEPTH(RULE_IDS),
        .WIDTH(COUNTER_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata)
    );

    // at most SIDE_DEPTH side ops are in flight, so this never fills
    inv_fifo #(
        .DEPTH(SIDE_DEPTH),
        .WIDTH(COUNTER_W)
    ) u_result_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (result_valid),
        .wdata_i(result),
        .full_o (result_full),
        .pop_i  (join_pop),
        .valid_o(result_head_valid[lane]),
        .rdata_o(result_bits),
        .count_o(result_count)
    );

    assign result_head[lane] = row_t'(result_bits);

`ifndef SYNTHESIS
    // lane slots the head side op has waited, for the wait bound
    logic [RUN_W:0] side_wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        side_wait_q <= '0;
      end else if (!side_valid || side_issue) begin
        side_wait_q <= '0;
      end else if (lane_slot[lane]) begin
        side_wait_q <= side_wait_q + 1'b1;
      end
    end

    `INV_ASSERT(stats_side_wait, 32'(side_wait_q) <= HIT_RUN)
`endif
    `INV_ASSERT_NEVER(stats_side_overflow, side_push && side_fifo_full)
    `INV_ASSERT_NEVER(stats_issue_both, frame_issue && side_issue)
    `INV_ASSERT(stats_run_range, 32'(run_q) <= HIT_RUN)
    `INV_ASSERT_NEVER(stats_result_overflow, result_valid && result_full)
    `INV_ASSERT(stats_side_fifo_count, 32'(side_fifo_count) <= 32'(side_count_q))
    `INV_ASSERT(stats_result_count, 32'(result_count) <= 32'(side_count_q))
  end

  // ===========================================================================
  // Join of both lanes, sums over two stages
  // ===========================================================================

  logic [FIFO_CNT_W-1:0] kind_count;
  logic                  kind_full;

  inv_fifo #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH(1)
  ) u_kind_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (side_push),
      .wdata_i(side_scan),
      .full_o (kind_full),
      .pop_i  (join_pop),
      .valid_o(kind_head_valid),
      .rdata_o(kind_head_scan),
      .count_o(kind_count)
  );

  assign join_pop = &result_head_valid;

  logic              j1_valid_q;
  logic              j1_scan_q;
  logic              j1_hit_q;
  logic [  HALF_W:0] j1_packets_lo_q;
  logic [  HALF_W:0] j1_bytes_lo_q;
  logic [HALF_W-1:0] j1_packets_hi0_q;
  logic [HALF_W-1:0] j1_packets_hi1_q;
  logic [HALF_W-1:0] j1_bytes_hi0_q;
  logic [HALF_W-1:0] j1_bytes_hi1_q;
  logic [HALF_W-1:0] packets_hi_sum;
  logic [HALF_W-1:0] bytes_hi_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      j1_valid_q       <= 1'b0;
      host_rsp_valid_o <= 1'b0;
      scan_rsp_valid_o <= 1'b0;
    end else begin
      j1_valid_q       <= join_pop;
      host_rsp_valid_o <= j1_valid_q && !j1_scan_q;
      scan_rsp_valid_o <= j1_valid_q && j1_scan_q;
    end
  end

  always_ff @(posedge clk_i) begin
    j1_scan_q <= kind_head_scan;
    j1_hit_q <= result_head[0].hit || result_head[1].hit;
    j1_packets_lo_q  <= {1'b0, result_head[0].packets[HALF_W-1:0]}
                      + {1'b0, result_head[1].packets[HALF_W-1:0]};
    j1_bytes_lo_q    <= {1'b0, result_head[0].bytes[HALF_W-1:0]}
                      + {1'b0, result_head[1].bytes[HALF_W-1:0]};
    j1_packets_hi0_q <= result_head[0].packets[COUNT_W-1:HALF_W];
    j1_packets_hi1_q <= result_head[1].packets[COUNT_W-1:HALF_W];
    j1_bytes_hi0_q <= result_head[0].bytes[COUNT_W-1:HALF_W];
    j1_bytes_hi1_q <= result_head[1].bytes[COUNT_W-1:HALF_W];
  end

  assign packets_hi_sum = j1_packets_hi0_q + j1_packets_hi1_q + HALF_W'(j1_packets_lo_q[HALF_W]);
  assign bytes_hi_sum   = j1_bytes_hi0_q + j1_bytes_hi1_q + HALF_W'(j1_bytes_lo_q[HALF_W]);

  always_ff @(posedge clk_i) begin
    host_packets_o              <= '0;
    host_bytes_o                <= '0;
    host_packets_o[COUNT_W-1:0] <= {packets_hi_sum, j1_packets_lo_q[HALF_W-1:0]};
    host_bytes_o[COUNT_W-1:0]   <= {bytes_hi_sum, j1_bytes_lo_q[HALF_W-1:0]};
    scan_hit_o                  <= j1_hit_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `INV_ASSERT_INIT(stats_srcs, (NUM_SRCS == 1) || (NUM_SRCS == 2))
  `INV_ASSERT_INIT(stats_count_w, (COUNT_W <= CNT_W) && (COUNT_W % 2 == 0))
  `INV_ASSERT(stats_join_kind, join_pop |-> kind_head_valid)
  `INV_ASSERT_NEVER(stats_kind_overflow, side_push && kind_full)
  `INV_ASSERT(stats_kind_count, kind_count == FIFO_CNT_W'(side_count_q))
  `INV_ASSERT(stats_host_rule_in_range, host_valid_i |-> (32'(host_i.rule_id) < RULE_IDS))
  `INV_ASSERT(stats_scan_rule_in_range, scan_valid_i |-> (32'(scan_rule_i) < RULE_IDS))
  `INV_ASSERT(stats_host_stable, (host_valid_i && !host_ready_o) |=> (host_valid_i && $stable
                                 (host_i)))

endmodule
