// =============================================================================
// inv_ram_sp_asap7.sv : single-port RAM tiled from ASAP7 fakeram macros
// =============================================================================

`include "inv_assert.svh"

module inv_ram_sp_asap7 #(
    parameter  int unsigned DEPTH        = 1024,
    parameter  int unsigned WIDTH        = 64,
    parameter  int unsigned GROUP_ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH),
    localparam int unsigned ADDR_W       = (DEPTH <= 1) ? 1 : $clog2(DEPTH),
    localparam int unsigned GROUPS       = ((DEPTH - 1) >> GROUP_ADDR_W) + 1
) (
    input  logic                         clk_i,
    input  logic                         req_i,
    input  logic                         we_i,
    input  logic [ADDR_W-1:0]            addr_i,
    input  logic [GROUPS-1:0][WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0]            rdata_o
);

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  // Every fakeram7 macro is costed as the tile array it would need, and the
  // least placed area wins. Costed on the bare outline, a deep array would
  // take hundreds of small macros to save a few percent.
  localparam int unsigned CANDIDATES = 9;

  // candidate outlines, in the order of the tile cases below
  localparam inv_asap7_pkg::macro_table_t CANDIDATE = '{
      0: '{depth: 2048, width: 39, x_nm: 20_330, y_nm: 166_600},
      1: '{depth: 256, width: 256, x_nm: 33_250, y_nm: 84_000},
      2: '{depth: 256, width: 32, x_nm: 8_360, y_nm: 42_000},
      3: '{depth: 256, width: 34, x_nm: 8_930, y_nm: 42_000},
      4: '{depth: 128, width: 64, x_nm: 16_720, y_nm: 21_600},
      5: '{depth: 64, width: 256, x_nm: 33_250, y_nm: 46_800},
      6: '{depth: 64, width: 21, x_nm: 5_510, y_nm: 11_200},
      7: '{depth: 64, width: 25, x_nm: 13_110, y_nm: 6_000},
      8: '{depth: 64, width: 28, x_nm: 14_630, y_nm: 6_000},
      default: '0
  };

  localparam int unsigned MACRO = inv_asap7_pkg::cheapest(CANDIDATE, CANDIDATES, DEPTH, WIDTH);
  localparam int unsigned MACRO_DEPTH = CANDIDATE[MACRO].depth;
  localparam int unsigned MACRO_WIDTH = CANDIDATE[MACRO].width;
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned SEL_W = (ROWS <= 1) ? 1 : $clog2(ROWS);

  logic [  GROUPS-1:0][COLS*MACRO_WIDTH-1:0] wdata_wide;
  logic [    ROWS-1:0][COLS*MACRO_WIDTH-1:0] rdata_rows;
  logic [MACRO_AW-1:0]                       macro_addr;
  logic [   SEL_W-1:0]                       row_sel;
  logic [   SEL_W-1:0]                       row_sel_q;

  // The padded write data stays at module level, one word per group, so a
  // RAM of one group synthesizes to the same netlist as before grouping.
  for (genvar group = 0; group < GROUPS; group++) begin : g_group_data
    assign wdata_wide[group] = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata_i[group]};
  end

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
  // A row lies in exactly one write data group when groups hold whole rows.
  if (GROUPS > 1 && GROUP_ADDR_W < MACRO_AW) begin : g_group_split
    $error(
        "inv_ram_sp_asap7: group of %0d words splits a %0d-deep tile",
        2 ** GROUP_ADDR_W,
        MACRO_DEPTH
    );
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    localparam int unsigned GROUP = (GROUPS > 1) ? (row * MACRO_DEPTH) >> GROUP_ADDR_W : 0;

    logic                        row_hit;
    logic                        ce;
    logic                        we;
    logic [        MACRO_AW-1:0] addr;

    // Each row takes its own write enable and address, so the enable and
    // address flops drive one gate per row and not the pin of every macro.
    // The write data comes from the row's group.
    assign row_hit = row_sel == SEL_W'(row);
    assign ce = req_i && row_hit;
    assign we = we_i && row_hit;
    assign addr = row_hit ? macro_addr : '0;

    for (genvar col = 0; col < COLS; col++) begin : g_col
      logic [MACRO_WIDTH-1:0] wd;
      logic [MACRO_WIDTH-1:0] rd;

      assign wd = wdata_wide[GROUP][col*MACRO_WIDTH+:MACRO_WIDTH];
      assign rdata_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH] = rd;

      case (MACRO)
        0: begin : g_fakeram7_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        1: begin : g_fakeram7_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        2: begin : g_fakeram7_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        3: begin : g_fakeram7_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        4: begin : g_fakeram7_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        5: begin : g_fakeram7_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        6: begin : g_fakeram7_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        7: begin : g_fakeram7_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        8: begin : g_fakeram7_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        default:
        begin : g_none
          $error("inv_ram_sp_asap7: no macro for index %0d", MACRO);
        end
      endcase
    end
  end

  assign rdata_o = WIDTH'(rdata_rows[row_sel_q]);

endmodule
