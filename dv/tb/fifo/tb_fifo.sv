// =============================================================================
// tb_fifo.sv : FIFO wrapper test, flop and RAM storage
// =============================================================================

`timescale 1ns / 1ps

module tb_fifo;

  localparam int unsigned SMALL_DEPTH = 8;
  localparam int unsigned SMALL_WIDTH = 32;
  localparam int unsigned LARGE_DEPTH = 64;
  localparam int unsigned LARGE_WIDTH = 512;
  localparam int unsigned CYCLES      = 20000;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  int unsigned checks;
  int unsigned errors;

  // ---------------------------------------------------------------------------
  // Flop FIFO
  // ---------------------------------------------------------------------------
  logic                   small_push;
  logic [SMALL_WIDTH-1:0] small_wdata;
  logic                   small_full;
  logic                   small_pop;
  logic                   small_valid;
  logic [SMALL_WIDTH-1:0] small_rdata;
  logic [4:0]             small_count;

  inv_fifo #(
    .DEPTH (SMALL_DEPTH),
    .WIDTH (SMALL_WIDTH)
  ) u_small (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .push_i  (small_push),
    .wdata_i (small_wdata),
    .full_o  (small_full),
    .pop_i   (small_pop),
    .valid_o (small_valid),
    .rdata_o (small_rdata),
    .count_o (small_count)
  );

  // ---------------------------------------------------------------------------
  // RAM FIFO
  // ---------------------------------------------------------------------------
  logic                   large_push;
  logic [LARGE_WIDTH-1:0] large_wdata;
  logic                   large_full;
  logic                   large_pop;
  logic                   large_valid;
  logic [LARGE_WIDTH-1:0] large_rdata;
  logic [7:0]             large_count;

  inv_fifo #(
    .DEPTH (LARGE_DEPTH),
    .WIDTH (LARGE_WIDTH)
  ) u_large (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .push_i  (large_push),
    .wdata_i (large_wdata),
    .full_o  (large_full),
    .pop_i   (large_pop),
    .valid_o (large_valid),
    .rdata_o (large_rdata),
    .count_o (large_count)
  );

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------
  logic [SMALL_WIDTH-1:0] small_model [$];
  logic [LARGE_WIDTH-1:0] large_model [$];

  function automatic logic [LARGE_WIDTH-1:0] wide_random();
    logic [LARGE_WIDTH-1:0] value;
    for (int word = 0; word < LARGE_WIDTH / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  task automatic check(input bit cond, input string what);
    checks++;
    if (!cond) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  // push and pop probabilities in percent, changed per phase
  int unsigned push_pct;
  int unsigned pop_pct;
  int unsigned max_large_count;
  bit          saw_small_full;
  bit          saw_large_full;
  bit          saw_b2b;

  task automatic drive_cycle();
    small_push  = ($urandom_range(99) < push_pct) && !small_full;
    small_wdata = $urandom;
    small_pop   = ($urandom_range(99) < pop_pct) && small_valid;
    large_push  = ($urandom_range(99) < push_pct) && !large_full;
    large_wdata = wide_random();
    large_pop   = ($urandom_range(99) < pop_pct) && large_valid;
    if (large_pop && large_push) saw_b2b = 1'b1;
    @(posedge clk);
    #0.1;
  endtask

  // compare outputs and update the models after each edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (small_valid) begin
        check(small_model.size() > 0 && small_rdata == small_model[0], "small FIFO data");
      end
      check(32'(small_count) == small_model.size(), "small FIFO count");
      check(small_full == (small_model.size() == SMALL_DEPTH), "small FIFO full flag");
      if (small_pop) void'(small_model.pop_front());
      if (small_push) small_model.push_back(small_wdata);

      if (large_valid) begin
        check(large_model.size() > 0 && large_rdata == large_model[0], "large FIFO data");
      end
      check(32'(large_count) == large_model.size(), "large FIFO count");
      if (large_pop) void'(large_model.pop_front());
      if (large_push) large_model.push_back(large_wdata);
      if (large_full) saw_large_full = 1'b1;
      if (small_full) saw_small_full = 1'b1;
      if (32'(large_count) > max_large_count) max_large_count = 32'(large_count);
    end
  end

  // the RAM FIFO's output stage may lag its count by up to three cycles
  always @(posedge clk) begin
    if (rst_n && large_model.size() > 3) begin
      check(large_valid, "large FIFO valid while holding words");
    end
  end

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    checks = 0;
    errors = 0;
    small_push = 1'b0;
    small_pop  = 1'b0;
    large_push = 1'b0;
    large_pop  = 1'b0;
    small_wdata = '0;
    large_wdata = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;

    // fill, drain, then mixed rates with back-to-back push and pop
    push_pct = 100; pop_pct = 0;
    repeat (100) drive_cycle();
    push_pct = 0; pop_pct = 100;
    repeat (100) drive_cycle();
    push_pct = 100; pop_pct = 100;
    repeat (2000) drive_cycle();
    for (int phase = 0; phase < 8; phase++) begin
      push_pct = $urandom_range(90, 10);
      pop_pct  = $urandom_range(90, 10);
      repeat (CYCLES / 8) drive_cycle();
      if (test == "reset_mid" && phase == 4) begin
        // reset in mid-operation: both FIFOs must come back empty
        #0.1 rst_n = 1'b0;
        small_model.delete();
        large_model.delete();
        small_push = 1'b0; small_pop = 1'b0; large_push = 1'b0; large_pop = 1'b0;
        @(posedge clk);
        #0.1;
        check(!small_valid && !large_valid, "FIFOs empty in reset");
        rst_n = 1'b1;
        // a push in the first cycle after reset ends
        push_pct = 100; pop_pct = 0;
        drive_cycle();
        push_pct = 50; pop_pct = 50;
      end
    end
    check(saw_small_full && saw_large_full, "both FIFOs reached full");
    check(saw_b2b, "simultaneous push and pop seen");

    inv_tb_pkg::report_verdict(checks, errors);
  end

  initial begin
    #200000;
    $display("TEST FAILED watchdog");
    $fatal(1);
  end

endmodule
