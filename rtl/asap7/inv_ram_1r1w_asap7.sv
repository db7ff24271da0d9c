// =============================================================================
// inv_ram_1r1w_asap7.sv : 1R1W RAM tiled from ASAP7 fakeregfile macros
// =============================================================================

`include "inv_assert.svh"

module inv_ram_1r1w_asap7 #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  // Costed like the single-port tiles, on the placed footprint of each
  // fakeregfile macro.
  localparam int unsigned CANDIDATES = 3;

  // candidate outlines, in the order of the tile cases below
  localparam inv_asap7_pkg::macro_table_t CANDIDATE = '{
      0: '{depth: 128, width: 64, x_nm: 8_360, y_nm: 33_600},
      1: '{depth: 64, width: 64, x_nm: 8_360, y_nm: 28_000},
      2: '{depth: 32, width: 46, x_nm: 6_080, y_nm: 16_800},
      default: '0
  };

  localparam int unsigned MACRO = inv_asap7_pkg::cheapest(CANDIDATE, CANDIDATES, DEPTH, WIDTH);
  localparam int unsigned MACRO_DEPTH = CANDIDATE[MACRO].depth;
  localparam int unsigned MACRO_WIDTH = CANDIDATE[MACRO].width;
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned SEL_W = (ROWS <= 1) ? 1 : $clog2(ROWS);

  logic [COLS*MACRO_WIDTH-1:0]                       wdata_wide;
  logic [            ROWS-1:0][COLS*MACRO_WIDTH-1:0] rdata_rows;
  logic [           SEL_W-1:0]                       wsel;
  logic [           SEL_W-1:0]                       rsel;
  logic [           SEL_W-1:0]                       rsel_q;

  assign wdata_wide = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata_i};

  if (ROWS > 1) begin : g_sel
    assign wsel = SEL_W'(waddr_i >> MACRO_AW);
    assign rsel = SEL_W'(raddr_i >> MACRO_AW);
  end else begin : g_one_row
    assign wsel = '0;
    assign rsel = '0;
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rsel_q <= rsel;
    end
  end

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      logic                   ren;
      logic                   wen;
      logic [MACRO_WIDTH-1:0] wd;
      logic [MACRO_WIDTH-1:0] rd;

      assign ren = re_i && (rsel == SEL_W'(row));
      assign wen = we_i && (wsel == SEL_W'(row));
      assign wd = wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH];
      assign rdata_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH] = rd;

      case (MACRO)
        0: begin : g_fakeregfile_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (MACRO_AW'(raddr_i)),
              .rdata_out(rd),
              .wen_in   (wen),
              .waddr_in (MACRO_AW'(waddr_i)),
              .wdata_in (wd),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
        1: begin : g_fakeregfile_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (MACRO_AW'(raddr_i)),
              .rdata_out(rd),
              .wen_in   (wen),
              .waddr_in (MACRO_AW'(waddr_i)),
              .wdata_in (wd),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
        2: begin : g_fakeregfile_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (MACRO_AW'(raddr_i)),
              .rdata_out(rd),
              .wen_in   (wen),
              .waddr_in (MACRO_AW'(waddr_i)),
              .wdata_in (wd),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
        default:
        begin : g_none
          $error("inv_ram_1r1w_asap7: no macro for index %0d", MACRO);
        end
      endcase
    end
  end

  assign rdata_o = WIDTH'(rdata_rows[rsel_q]);

endmodule
