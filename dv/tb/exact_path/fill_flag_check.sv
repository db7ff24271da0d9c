// =============================================================================
// fill_flag_check.sv : bucket full flags against the table
// =============================================================================

// The table is shadowed from the bank write ports. The flag of a bucket must
// be set exactly when every way of its row is valid. The flags and the banks
// take a row write at the same clock edge, so every flag of every bank is
// compared in every cycle outside reset, and each flag that the search reads
// is compared as it is read.
module fill_flag_check
  import inv_pkg::*;
#(
    parameter  int unsigned NUM_BANKS    = NUM_BANKS_DEF,
    parameter  int unsigned BANK_ENTRIES = BANK_ENTRIES_DEF,
    localparam int unsigned ROWS         = bank_rows(BANK_ENTRIES),
    localparam int unsigned ROW_BITS     = $clog2(ROWS),
    localparam int unsigned BANK_SEL_W   = $clog2(NUM_BANKS)
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    // bank writes
    input logic        [ NUM_BANKS-1:0]                         write_a_i,
    input logic        [ NUM_BANKS-1:0]                         write_b_i,
    input logic        [  ROW_BITS-1:0]                         row_a_i,
    input logic        [  ROW_BITS-1:0]                         row_b_i,
    input inv_bucket_t                                          wdata_i,
    // flags and the search's reads of them
    input logic        [ NUM_BANKS-1:0][     1:0][    ROWS-1:0] flags_i,
    input logic        [BANK_SEL_W-1:0]                         bank_i,
    input logic                                                 check_valid_i,
    input logic        [           1:0][WAYS-1:0][ROW_BITS-1:0] query_row_i,
    input logic        [           1:0][WAYS-1:0]               query_full_i
);

  localparam int unsigned SHOWN = 4;

  function automatic logic row_full(input inv_bucket_t row);
    int unsigned valid_ways;
    valid_ways = 0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      valid_ways += int'(row[way].valid);
    end
    return valid_ways == WAYS;
  endfunction

  // ===========================================================================
  // Table shadow
  // ===========================================================================
  inv_bucket_t                                shadow_q     [NUM_BANKS][2][ROWS];
  logic        [NUM_BANKS-1:0][1:0][ROWS-1:0] table_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_full_q <= '0;
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        for (int unsigned row = 0; row < ROWS; row++) begin
          shadow_q[bank][0][row] <= '0;
          shadow_q[bank][1][row] <= '0;
        end
      end
    end else begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (write_a_i[bank]) begin
          shadow_q[bank][0][row_a_i]     <= wdata_i;
          table_full_q[bank][0][row_a_i] <= row_full(wdata_i);
        end
        if (write_b_i[bank]) begin
          shadow_q[bank][1][row_b_i]     <= wdata_i;
          table_full_q[bank][1][row_b_i] <= row_full(wdata_i);
        end
      end
    end
  end

  // ===========================================================================
  // Reports
  // ===========================================================================
  function automatic string row_state(input int unsigned bank, input int unsigned half,
                                      input int unsigned row);
    string text;
    text = "";
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (shadow_q[bank][half][row][way].valid) begin
        text = {text, $sformatf(" way %0d rule %0d", way, shadow_q[bank][half][row][way].rule_id)};
      end else begin
        text = {text, $sformatf(" way %0d free", way)};
      end
    end
    return text;
  endfunction

  function automatic string flag_text(input int unsigned bank, input int unsigned half,
                                      input int unsigned row, input logic flag);
    return $sformatf(
        "bank %0d half %s bucket %0d full flag %0b, table row%s",
        bank,
        (half != 0) ? "B" : "A",
        row,
        flag,
        row_state(
            bank, half, row
        )
    );
  endfunction

  // ===========================================================================
  // Counts
  // ===========================================================================
  longint unsigned cycles = 0;
  longint unsigned writes = 0;
  longint unsigned fills = 0;
  longint unsigned empties = 0;
  longint unsigned reads = 0;

  always @(posedge clk_i) begin
    logic row_was_full;
    logic row_is_full;
    if (rst_ni) begin
      cycles++;
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        for (int unsigned half = 0; half < 2; half++) begin
          if ((half != 0) ? write_b_i[bank] : write_a_i[bank]) begin
            row_was_full = table_full_q[bank][half][(half!=0)?row_b_i : row_a_i];
            row_is_full  = row_full(wdata_i);
            writes++;
            fills += longint'(row_is_full && !row_was_full);
            empties += longint'(!row_is_full && row_was_full);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Every flag, every cycle
  // ===========================================================================
  always @(posedge clk_i) begin : every_flag
    int unsigned wrong;
    if (rst_ni && (flags_i != table_full_q)) begin
      wrong = 0;
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        for (int unsigned half = 0; half < 2; half++) begin
          for (int unsigned row = 0; row < ROWS; row++) begin
            if (flags_i[bank][half][row] != table_full_q[bank][half][row]) begin
              if (wrong < SHOWN) begin
                $display("ERROR: fill_flag_check: %s", flag_text(bank, half, row,
                                                                 flags_i[bank][half][row]));
              end
              wrong++;
            end
          end
        end
      end
      $error("fill_flag_check: %0d full flags differ from the table", wrong);
    end
  end

  // ===========================================================================
  // Flags as the search reads them
  // ===========================================================================
  always @(posedge clk_i) begin : search_reads
    int unsigned bank;
    int unsigned row;
    if (rst_ni && check_valid_i && (32'(bank_i) < NUM_BANKS)) begin
      bank = int'(bank_i);
      for (int unsigned half = 0; half < 2; half++) begin
        for (int unsigned port = 0; port < WAYS; port++) begin
          row = int'(query_row_i[half][port]);
          reads++;
          if (query_full_i[half][port] != table_full_q[bank][half][row]) begin
            $error("fill_flag_check: search port %0d reads %s", port, flag_text(
                   bank, half, row, query_full_i[half][port]));
          end
        end
      end
    end
  end

  final begin
    $display("fill_flag_check: every flag checked on %0d cycles, %0d row writes", cycles, writes);
    $display("fill_flag_check: %0d buckets filled, %0d emptied, %0d search reads checked", fills,
             empties, reads);
  end

endmodule
