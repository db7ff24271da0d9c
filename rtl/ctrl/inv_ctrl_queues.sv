// =============================================================================
// inv_ctrl_queues.sv : completion and event queues
// =============================================================================

`include "inv_assert.svh"

module inv_ctrl_queues
  import inv_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH = 16,
    localparam int unsigned LEVEL_W     = $clog2(QUEUE_DEPTH + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // completions
    input  logic                   cpl_push_i,
    input  inv_cpl_t               cpl_i,
    input  logic                   cpl_pop_i,
    output logic                   cpl_valid_o,
    output inv_cpl_t               cpl_head_o,
    output logic     [LEVEL_W-1:0] cpl_level_o,
    // events, offered by inv_age
    input  logic                   evt_valid_i,
    input  inv_evt_t               evt_i,
    output logic                   evt_ready_o,
    input  logic                   evt_pop_i,
    output logic                   evt_valid_o,
    output inv_evt_t               evt_head_o,
    output logic     [LEVEL_W-1:0] evt_level_o,
    output logic                   evt_refused_o
);

  localparam int unsigned CPL_W = $bits(inv_cpl_t);
  localparam int unsigned EVT_W = $bits(inv_evt_t);
  localparam int unsigned FIFO_W = $clog2(QUEUE_DEPTH + 3) + 1;

  logic              alive_q;
  logic              cpl_full;
  logic [ CPL_W-1:0] cpl_bits;
  logic [FIFO_W-1:0] cpl_count;
  logic              evt_full;
  logic [ EVT_W-1:0] evt_bits;
  logic [FIFO_W-1:0] evt_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Completion queue
  // ===========================================================================

  inv_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(CPL_W)
  ) u_cpl_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (cpl_push_i),
      .wdata_i(CPL_W'(cpl_i)),
      .full_o (cpl_full),
      .pop_i  (cpl_pop_i && cpl_valid_o),
      .valid_o(cpl_valid_o),
      .rdata_o(cpl_bits),
      .count_o(cpl_count)
  );

  assign cpl_head_o = cpl_valid_o ? inv_cpl_t'(cpl_bits) : '0;
  assign cpl_level_o = LEVEL_W'(cpl_count);

  // ===========================================================================
  // Event queue
  // ===========================================================================

  assign evt_ready_o = alive_q && !evt_full;
  assign evt_refused_o = alive_q && evt_valid_i && evt_full;

  inv_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(EVT_W)
  ) u_evt_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (evt_valid_i && evt_ready_o),
      .wdata_i(EVT_W'(evt_i)),
      .full_o (evt_full),
      .pop_i  (evt_pop_i && evt_valid_o),
      .valid_o(evt_valid_o),
      .rdata_o(evt_bits),
      .count_o(evt_count)
  );

  assign evt_head_o  = evt_valid_o ? inv_evt_t'(evt_bits) : '0;
  assign evt_level_o = LEVEL_W'(evt_count);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `INV_ASSERT_NEVER(queues_cpl_overflow, cpl_push_i && cpl_full)
  `INV_ASSERT(queues_cpl_level, 32'(cpl_count) <= QUEUE_DEPTH)
  `INV_ASSERT(queues_evt_level, 32'(evt_count) <= QUEUE_DEPTH)

endmodule
