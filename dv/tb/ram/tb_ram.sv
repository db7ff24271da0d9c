// =============================================================================
// tb_ram.sv : RAM wrapper test over several shapes
// =============================================================================

`timescale 1ns / 1ps

module tb_ram;

  localparam int unsigned SHAPES = 5;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  logic        [SHAPES-1:0] done;
  int unsigned              checks [SHAPES];
  int unsigned              errors [SHAPES];

  // flops, one 256-deep macro stack, narrow deep tiles, shallow wide tiles,
  // write data in three groups
  ram_check #(.DEPTH(32),   .WIDTH(40))  u_small  (.clk(clk), .done(done[0]), .checks(checks[0]), .errors(errors[0]));
  ram_check #(.DEPTH(256),  .WIDTH(300)) u_medium (.clk(clk), .done(done[1]), .checks(checks[1]), .errors(errors[1]));
  ram_check #(.DEPTH(4096), .WIDTH(100)) u_deep   (.clk(clk), .done(done[2]), .checks(checks[2]), .errors(errors[2]));
  ram_check #(.DEPTH(64),   .WIDTH(520)) u_wide   (.clk(clk), .done(done[3]), .checks(checks[3]), .errors(errors[3]));
  ram_check #(.DEPTH(1280), .WIDTH(200), .GROUP_ADDR_W(9)) u_grouped (.clk(clk), .done(done[4]), .checks(checks[4]), .errors(errors[4]));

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
    inv_tb_pkg::report_verdict(total_checks, total_errors);
  end

  initial begin
    #400000;
    $display("TEST FAILED watchdog");
    $fatal(1);
  end

endmodule
