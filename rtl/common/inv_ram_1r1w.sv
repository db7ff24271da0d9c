// =============================================================================
// inv_ram_1r1w.sv : one-read one-write RAM wrapper, registered read
// =============================================================================

`include "inv_assert.svh"

// A read in cycle t returns data in cycle t+1. A read and a write of the same
// address in one cycle return the old data.
module inv_ram_1r1w #(
  parameter int unsigned DEPTH      = 32,
  parameter int unsigned WIDTH      = 64,
  parameter int unsigned FLOP_LIMIT = 4096,
  localparam int unsigned ADDR_W    = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [WIDTH-1:0]  rdata_o
);

`ifdef INV_ASAP7
  localparam bit MACROS_ON = 1'b1;
`else
  localparam bit MACROS_ON = 1'b0;
`endif
  localparam bit USE_MACRO = MACROS_ON && (DEPTH * WIDTH > FLOP_LIMIT);

  if (USE_MACRO) begin : g_macro
`ifdef INV_ASAP7
    inv_ram_1r1w_asap7 #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH)
    ) u_tiles (
      .clk_i   (clk_i),
      .we_i    (we_i),
      .waddr_i (waddr_i),
      .wdata_i (wdata_i),
      .re_i    (re_i),
      .raddr_i (raddr_i),
      .rdata_o (rdata_o)
    );
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `INV_ASSERT(ram_waddr_in_range, we_i |-> (32'(waddr_i) < DEPTH))
  `INV_ASSERT(ram_raddr_in_range, re_i |-> (32'(raddr_i) < DEPTH))

endmodule
