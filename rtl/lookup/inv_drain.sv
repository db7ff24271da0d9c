// =============================================================================
// inv_drain.sv : keys in flight per source and drain snapshot
// =============================================================================

`include "inv_assert.svh"

module inv_drain
  import inv_pkg::*;
#(
    parameter int unsigned NUM_SRCS = 2,
    parameter int unsigned COUNT_W  = 10
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                issue_i,
    input  logic [   SRC_W-1:0] issue_src_i,
    input  logic [NUM_SRCS-1:0] retire_i,
    input  logic                drain_i,
    output logic                busy_o
);

  logic [NUM_SRCS-1:0][COUNT_W-1:0] inflight_q;
  logic [NUM_SRCS-1:0][COUNT_W-1:0] left_q;
  logic [NUM_SRCS-1:0]              issue;
  logic [NUM_SRCS-1:0]              left_busy;

  for (genvar src = 0; src < NUM_SRCS; src++) begin : g_src
    assign issue[src] = issue_i && (32'(issue_src_i) == src);

    // ---------------------------------------------------------------------
    // Keys issued and not yet retired
    // ---------------------------------------------------------------------
    // The decrement saturates so that a stray retire cannot wrap the count
    // and hold every later drain open.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        inflight_q[src] <= '0;
      end else if (issue[src] && !retire_i[src]) begin
        inflight_q[src] <= inflight_q[src] + 1'b1;
      end else if (!issue[src] && retire_i[src] && (inflight_q[src] != '0)) begin
        inflight_q[src] <= inflight_q[src] - 1'b1;
      end
    end

    // ---------------------------------------------------------------------
    // Retirements still owed to the drain
    // ---------------------------------------------------------------------
    // Retirement is in order per source, so a later snapshot covers every
    // key of an earlier one and simply replaces it.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        left_q[src] <= '0;
      end else if (drain_i) begin
        left_q[src] <= inflight_q[src] - COUNT_W'(retire_i[src] && (inflight_q[src] != '0));
      end else if (retire_i[src] && (left_q[src] != '0)) begin
        left_q[src] <= left_q[src] - 1'b1;
      end
    end

    assign left_busy[src] = (left_q[src] != '0);

    `INV_ASSERT_NEVER(inflight_underflow, retire_i[src] && (inflight_q[src] == '0))
    `INV_ASSERT_NEVER(inflight_overflow, issue[src] && !retire_i[src] && (inflight_q[src] == '1))
    `INV_ASSERT(left_within_inflight, left_q[src] <= inflight_q[src])
  end

  assign busy_o = |left_busy;

  `INV_ASSERT_INIT(sources_fit, (NUM_SRCS >= 1) && (NUM_SRCS <= (1 << SRC_W)))
  `INV_ASSERT_NEVER(issue_src_range, issue_i && (32'(issue_src_i) >= NUM_SRCS))

endmodule
