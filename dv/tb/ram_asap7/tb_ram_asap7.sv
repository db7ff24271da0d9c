// =============================================================================
// tb_ram_asap7.sv : RAM wrapper test on the ASAP7 macro tiles
// =============================================================================

`timescale 1ns / 1ps

// Built with INV_ASAP7, so every shape above the flop limit sits on macro
// tiles. The shapes together reach every macro that the tilers choose at the
// minimum, default and maximum points. Each tile probe names the macro its
// shape must get, so a change of the tiler's choice fails the build.
module tb_ram_asap7;

  localparam int unsigned SHAPES = 9;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  logic        [SHAPES-1:0] done;
  int unsigned              checks    [SHAPES];
  int unsigned              errors    [SHAPES];
  int unsigned              sp_writes [SHAPES];
  int unsigned              sp_reads  [SHAPES];
  int unsigned              rf_writes [SHAPES];
  int unsigned              rf_reads  [SHAPES];

  // ---------------------------------------------------------------------------
  // Shapes
  // ---------------------------------------------------------------------------
  // single-port tile and 1R1W tile of each shape
  ram_check #(.DEPTH(32),   .WIDTH(40))  u_small   (.clk(clk), .done(done[0]), .checks(checks[0]), .errors(errors[0]));  // flops    flops
  ram_check #(.DEPTH(256),  .WIDTH(300)) u_medium  (.clk(clk), .done(done[1]), .checks(checks[1]), .errors(errors[1]));  // 128x64   rf 128x64
  ram_check #(.DEPTH(4096), .WIDTH(100)) u_deep    (.clk(clk), .done(done[2]), .checks(checks[2]), .errors(errors[2]));  // 2048x39  rf 128x64
  ram_check #(.DEPTH(64),   .WIDTH(520)) u_wide    (.clk(clk), .done(done[3]), .checks(checks[3]), .errors(errors[3]));  // 64x28    rf 64x64
  ram_check #(.DEPTH(512),  .WIDTH(200)) u_action  (.clk(clk), .done(done[4]), .checks(checks[4]), .errors(errors[4]));  // 256x256  rf 128x64
  ram_check #(.DEPTH(2112), .WIDTH(129)) u_counter (.clk(clk), .done(done[5]), .checks(checks[5]), .errors(errors[5]));  // 256x34   rf 128x64
  ram_check #(.DEPTH(64),   .WIDTH(100)) u_level   (.clk(clk), .done(done[6]), .checks(checks[6]), .errors(errors[6]));  // 64x25    rf 64x64
  ram_check #(.DEPTH(32),   .WIDTH(130)) u_queue   (.clk(clk), .done(done[7]), .checks(checks[7]), .errors(errors[7]));  // 64x28    rf 32x46

  // write data in groups of two tile rows, the last group one row
  ram_check #(.DEPTH(1280), .WIDTH(200), .GROUP_ADDR_W(9)) u_grouped (.clk(clk), .done(done[8]), .checks(checks[8]), .errors(errors[8]));  // 256x256  rf 128x64

  // ---------------------------------------------------------------------------
  // Tile probes, on the last row of each shape
  // ---------------------------------------------------------------------------
  task automatic tally_sp(int unsigned shape, logic ce, logic we);
    if (ce && we) sp_writes[shape]++;
    if (ce && !we) sp_reads[shape]++;
  endtask

  task automatic tally_rf(int unsigned shape, logic wen, logic ren);
    if (wen) rf_writes[shape]++;
    if (ren) rf_reads[shape]++;
  endtask

  initial begin
    for (int shape = 0; shape < SHAPES; shape++) begin
      sp_writes[shape] = 0;
      sp_reads[shape]  = 0;
      rf_writes[shape] = 0;
      rf_reads[shape]  = 0;
    end
  end

  always @(posedge clk) begin
    tally_sp(1, u_medium.u_sp.g_macro.u_tiles.g_row[1].g_col[0].g_fakeram7_128x64.u_macro.ce_in,
             u_medium.u_sp.g_macro.u_tiles.g_row[1].g_col[0].g_fakeram7_128x64.u_macro.we_in);
    tally_rf(1, u_medium.u_dp.g_macro.u_tiles.g_row[1].g_col[0].g_fakeregfile_128x64.u_macro.wen_in,
             u_medium.u_dp.g_macro.u_tiles.g_row[1].g_col[0].g_fakeregfile_128x64.u_macro.ren_in);

    tally_sp(2, u_deep.u_sp.g_macro.u_tiles.g_row[1].g_col[0].g_fakeram7_2048x39.u_macro.ce_in,
             u_deep.u_sp.g_macro.u_tiles.g_row[1].g_col[0].g_fakeram7_2048x39.u_macro.we_in);
    tally_rf(2, u_deep.u_dp.g_macro.u_tiles.g_row[31].g_col[0].g_fakeregfile_128x64.u_macro.wen_in,
             u_deep.u_dp.g_macro.u_tiles.g_row[31].g_col[0].g_fakeregfile_128x64.u_macro.ren_in);

    tally_sp(3, u_wide.u_sp.g_macro.u_tiles.g_row[0].g_col[0].g_fakeram7_64x28.u_macro.ce_in,
             u_wide.u_sp.g_macro.u_tiles.g_row[0].g_col[0].g_fakeram7_64x28.u_macro.we_in);
    tally_rf(3, u_wide.u_dp.g_macro.u_tiles.g_row[0].g_col[0].g_fakeregfile_64x64.u_macro.wen_in,
             u_wide.u_dp.g_macro.u_tiles.g_row[0].g_col[0].g_fakeregfile_64x64.u_macro.ren_in);

    tally_sp(4, u_action.u_sp.g_macro.u_tiles.g_row[1].g_col[0].g_fakeram7_256x256.u_macro.ce_in,
             u_action.u_sp.g_macro.u_tiles.g_row[1].g_col[0].g_fakeram7_256x256.u_macro.we_in);
    tally_rf(4, u_action.u_dp.g_macro.u_tiles.g_row[3].g_col[0].g_fakeregfile_128x64.u_macro.wen_in,
             u_action.u_dp.g_macro.u_tiles.g_row[3].g_col[0].g_fakeregfile_128x64.u_macro.ren_in);

    tally_sp(5, u_counter.u_sp.g_macro.u_tiles.g_row[8].g_col[0].g_fakeram7_256x34.u_macro.ce_in,
             u_counter.u_sp.g_macro.u_tiles.g_row[8].g_col[0].g_fakeram7_256x34.u_macro.we_in);
    tally_rf(5, u_counter.u_dp.g_macro.u_tiles.g_row[16].g_col[0].g_fakeregfile_128x64.u_macro.wen_in,
             u_counter.u_dp.g_macro.u_tiles.g_row[16].g_col[0].g_fakeregfile_128x64.u_macro.ren_in);

    tally_sp(6, u_level.u_sp.g_macro.u_tiles.g_row[0].g_col[0].g_fakeram7_64x25.u_macro.ce_in,
             u_level.u_sp.g_macro.u_tiles.g_row[0].g_col[0].g_fakeram7_64x25.u_macro.we_in);
    tally_rf(6, u_level.u_dp.g_macro.u_tiles.g_row[0].g_col[0].g_fakeregfile_64x64.u_macro.wen_in,
             u_level.u_dp.g_macro.u_tiles.g_row[0].g_col[0].g_fakeregfile_64x64.u_macro.ren_in);

    tally_sp(7, u_queue.u_sp.g_macro.u_tiles.g_row[0].g_col[0].g_fakeram7_64x28.u_macro.ce_in,
             u_queue.u_sp.g_macro.u_tiles.g_row[0].g_col[0].g_fakeram7_64x28.u_macro.we_in);
    tally_rf(7, u_queue.u_dp.g_macro.u_tiles.g_row[0].g_col[0].g_fakeregfile_32x46.u_macro.wen_in,
             u_queue.u_dp.g_macro.u_tiles.g_row[0].g_col[0].g_fakeregfile_32x46.u_macro.ren_in);

    tally_sp(8, u_grouped.u_sp.g_macro.u_tiles.g_row[4].g_col[0].g_fakeram7_256x256.u_macro.ce_in,
             u_grouped.u_sp.g_macro.u_tiles.g_row[4].g_col[0].g_fakeram7_256x256.u_macro.we_in);
    tally_rf(8, u_grouped.u_dp.g_macro.u_tiles.g_row[9].g_col[0].g_fakeregfile_128x64.u_macro.wen_in,
             u_grouped.u_dp.g_macro.u_tiles.g_row[9].g_col[0].g_fakeregfile_128x64.u_macro.ren_in);
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned total_checks;
    int unsigned total_errors;
    wait (&done);
    total_checks = 0;
    total_errors = 0;
    for (int shape = 0; shape < SHAPES; shape++) begin
      total_checks += checks[shape];
      total_errors += errors[shape];
    end

    // shape 0 is held in flops
    for (int shape = 1; shape < SHAPES; shape++) begin
      total_checks++;
      if (sp_writes[shape] == 0 || sp_reads[shape] == 0 || rf_writes[shape] == 0
          || rf_reads[shape] == 0) begin
        total_errors++;
        $display("ERROR shape %0d: last tile row not both written and read (%0d %0d %0d %0d)",
                 shape, sp_writes[shape], sp_reads[shape], rf_writes[shape], rf_reads[shape]);
      end
    end

    inv_tb_pkg::report_verdict(total_checks, total_errors);
  end

  initial begin
    #400000;
    $display("TEST FAILED watchdog");
    $fatal(1);
  end

endmodule
