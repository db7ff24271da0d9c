// =============================================================================
// inv_cuckoo_fill.sv : full flag of every bucket
// =============================================================================

`include "inv_assert.svh"

module inv_cuckoo_fill
  import inv_pkg::*;
#(
    parameter  int unsigned NUM_BANKS    = NUM_BANKS_DEF,
    parameter  int unsigned BANK_ENTRIES = BANK_ENTRIES_DEF,
    localparam int unsigned ROWS         = bank_rows(BANK_ENTRIES),
    localparam int unsigned ROW_BITS     = $clog2(ROWS),
    localparam int unsigned BANK_SEL_W   = $clog2(NUM_BANKS)
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    // row writes of the engine, as the banks take them
    input  logic        [ NUM_BANKS-1:0]                         write_a_i,
    input  logic        [ NUM_BANKS-1:0]                         write_b_i,
    input  logic        [  ROW_BITS-1:0]                         row_a_i,
    input  logic        [  ROW_BITS-1:0]                         row_b_i,
    input  inv_bucket_t                                          wdata_i,
    // queries of the active bank, four per half
    input  logic        [BANK_SEL_W-1:0]                         bank_i,
    input  logic        [           1:0][WAYS-1:0][ROW_BITS-1:0] query_row_i,
    output logic        [           1:0][WAYS-1:0]               full_o
);

  // The flags mirror the tables, which the banks clear after reset and which
  // only the engine writes. Each flag is set when its bucket row is written
  // with every way valid and cleared by any other write of that row.
  logic [NUM_BANKS-1:0][1:0][ROWS-1:0] full_q;
  logic                                wdata_full;

  assign wdata_full = bucket_full(wdata_i);

  // ===========================================================================
  // Flags
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        full_q[bank] <= '0;
      end
    end else begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (write_a_i[bank]) begin
          full_q[bank][0][row_a_i] <= wdata_full;
        end
        if (write_b_i[bank]) begin
          full_q[bank][1][row_b_i] <= wdata_full;
        end
      end
    end
  end

  // ===========================================================================
  // Queries
  // ===========================================================================
  logic [1:0][ROWS-1:0] bank_full;

  assign bank_full = full_q[bank_i];

  always_comb begin
    for (int unsigned half = 0; half < 2; half++) begin
      for (int unsigned port = 0; port < WAYS; port++) begin
        full_o[half][port] = bank_full[half][query_row_i[half][port]];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_INIT(fill_rows_fit, ROWS == (1 << ROW_BITS))

  `INV_ASSERT_NEVER(fill_other_bank, |((write_a_i | write_b_i) & ~(NUM_BANKS'(1'b1) << bank_i)))

endmodule
