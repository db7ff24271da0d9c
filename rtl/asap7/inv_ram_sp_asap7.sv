// =============================================================================
// inv_ram_sp_asap7.sv : single-port RAM tiled from ASAP7 fakeram macros
// =============================================================================

`include "inv_assert.svh"

module inv_ram_sp_asap7 #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  // Deep and narrow arrays use the 2048x39 macro, shallow ones the 64x256,
  // the rest stacks of 256x256.
  localparam int unsigned MACRO_DEPTH = (DEPTH >= 2048 && WIDTH <= 160) ? 2048
                                      : (DEPTH <= 64)                   ? 64
                                      :                                   256;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 2048) ? 39 : 256;
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned SEL_W = (ROWS <= 1) ? 1 : $clog2(ROWS);

  logic [COLS*MACRO_WIDTH-1:0]                       wdata_wide;
  logic [            ROWS-1:0][COLS*MACRO_WIDTH-1:0] rdata_rows;
  logic [        MACRO_AW-1:0]                       macro_addr;
  logic [           SEL_W-1:0]                       row_sel;
  logic [           SEL_W-1:0]                       row_sel_q;

  assign wdata_wide = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata_i};
  assign macro_addr = MACRO_AW'(addr_i);

  if (ROWS > 1) begin : g_row_sel
    assign row_sel = SEL_W'(addr_i >> MACRO_AW);
  end else begin : g_one_row
    assign row_sel = '0;
  end

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      row_sel_q <= row_sel;
    end
  end

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic ce;
    assign ce = req_i && (row_sel == SEL_W'(row));

    for (genvar col = 0; col < COLS; col++) begin : g_col
      if (MACRO_DEPTH == 2048) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO_DEPTH == 64) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  assign rdata_o = WIDTH'(rdata_rows[row_sel_q]);

endmodule
