// =============================================================================
// inv_ram_sp.sv : single-port RAM wrapper, registered read
// =============================================================================

`include "inv_assert.svh"

// One access per cycle. A read in cycle t returns data in cycle t+1 and holds
// it until the next read. A write returns nothing. The ASAP7 build maps depths
// and widths over FLOP_LIMIT bits onto macro tiles.
//
// The write data comes in one copy per group of 2**GROUP_ADDR_W words, and a
// write takes the copy of its own group. A deep RAM uses this to split the
// fanout of its write data over the tile rows. The default is one group.
module inv_ram_sp #(
    parameter  int unsigned DEPTH        = 1024,
    parameter  int unsigned WIDTH        = 64,
    parameter  int unsigned FLOP_LIMIT   = 4096,
    parameter  int unsigned GROUP_ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH),
    localparam int unsigned ADDR_W       = (DEPTH <= 1) ? 1 : $clog2(DEPTH),
    localparam int unsigned GROUPS       = ((DEPTH - 1) >> GROUP_ADDR_W) + 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         req_i,
    input  logic                         we_i,
    input  logic [ADDR_W-1:0]            addr_i,
    input  logic [GROUPS-1:0][WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0]            rdata_o
);

`ifdef INV_ASAP7
  localparam bit MACROS_ON = 1'b1;
`else
  localparam bit MACROS_ON = 1'b0;
`endif
  localparam bit USE_MACRO = MACROS_ON && (DEPTH * WIDTH > FLOP_LIMIT);

  if (USE_MACRO) begin : g_macro
`ifdef INV_ASAP7
    inv_ram_sp_asap7 #(
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .GROUP_ADDR_W(GROUP_ADDR_W)
    ) u_tiles (
        .clk_i  (clk_i),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;
    logic [WIDTH-1:0] wdata;

    if (GROUPS > 1) begin : g_group_sel
      assign wdata = wdata_i[addr_i[ADDR_W-1:GROUP_ADDR_W]];
    end else begin : g_one_group
      assign wdata = wdata_i[0];
    end

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `INV_ASSERT(ram_addr_in_range, req_i |-> (32'(addr_i) < DEPTH))
  `INV_ASSERT_KNOWN(ram_req_known, req_i)

endmodule
