// =============================================================================
// ram_check.sv : random check of one single-port and one 1R1W RAM
// =============================================================================

`timescale 1ns / 1ps

module ram_check #(
  parameter int unsigned DEPTH        = 256,
  parameter int unsigned WIDTH        = 72,
  parameter int unsigned GROUP_ADDR_W = $clog2(DEPTH)
) (
  input  logic        clk,
  output logic        done,
  output int unsigned checks,
  output int unsigned errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned GROUPS = ((DEPTH - 1) >> GROUP_ADDR_W) + 1;
  localparam int unsigned CYCLES = 20000;

  logic rst_n;

  task automatic check(input bit cond, input string what);
    checks++;
    if (!cond) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Devices
  // ---------------------------------------------------------------------------
  logic                         sp_req;
  logic                         sp_we;
  logic [ADDR_W-1:0]            sp_addr;
  logic [GROUPS-1:0][WIDTH-1:0] sp_wdata;
  logic [WIDTH-1:0]             sp_rdata;

  inv_ram_sp #(
    .DEPTH        (DEPTH),
    .WIDTH        (WIDTH),
    .GROUP_ADDR_W (GROUP_ADDR_W)
  ) u_sp (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .req_i   (sp_req),
    .we_i    (sp_we),
    .addr_i  (sp_addr),
    .wdata_i (sp_wdata),
    .rdata_o (sp_rdata)
  );

  logic              dp_we;
  logic [ADDR_W-1:0] dp_waddr;
  logic [WIDTH-1:0]  dp_wdata;
  logic              dp_re;
  logic [ADDR_W-1:0] dp_raddr;
  logic [WIDTH-1:0]  dp_rdata;

  inv_ram_1r1w #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH)
  ) u_dp (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .we_i    (dp_we),
    .waddr_i (dp_waddr),
    .wdata_i (dp_wdata),
    .re_i    (dp_re),
    .raddr_i (dp_raddr),
    .rdata_o (dp_rdata)
  );

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] sp_model [DEPTH];
  logic [WIDTH-1:0] dp_model [DEPTH];
  logic [WIDTH-1:0] sp_expect;
  logic [WIDTH-1:0] dp_expect;
  bit               sp_expect_valid;
  bit               dp_expect_valid;
  bit               saw_same_addr;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] value;
    for (int word = 0; word <= WIDTH / 32; word++) value[word*32+:32] = $urandom;
    return WIDTH'(value);
  endfunction

  // every group gets its own word, so a write that takes another group's copy
  // stores the wrong data
  function automatic logic [GROUPS-1:0][WIDTH-1:0] random_group_words();
    logic [GROUPS-1:0][WIDTH-1:0] words;
    for (int group = 0; group < GROUPS; group++) words[group] = random_word();
    return words;
  endfunction

  always @(posedge clk) begin
    if (sp_expect_valid) check(sp_rdata == sp_expect, "single-port read data");
    if (dp_expect_valid) check(dp_rdata == dp_expect, "1R1W read data");
    sp_expect_valid <= 1'b0;
    dp_expect_valid <= 1'b0;
    if (sp_req && !sp_we) begin
      sp_expect       <= sp_model[sp_addr];
      sp_expect_valid <= 1'b1;
    end
    if (sp_req && sp_we) sp_model[sp_addr] <= sp_wdata[32'(sp_addr) >> GROUP_ADDR_W];
    if (dp_re) begin
      dp_expect       <= dp_model[dp_raddr];
      dp_expect_valid <= 1'b1;
    end
    if (dp_we) dp_model[dp_waddr] <= dp_wdata;
    if (dp_we && dp_re && dp_waddr == dp_raddr) saw_same_addr = 1'b1;
  end

  initial begin
    done = 1'b0;
    checks = 0;
    errors = 0;
    sp_req = 1'b0;
    sp_we = 1'b0;
    sp_addr = '0;
    sp_wdata = '0;
    dp_we = 1'b0;
    dp_re = 1'b0;
    dp_waddr = '0;
    dp_raddr = '0;
    dp_wdata = '0;
    sp_expect_valid = 1'b0;
    dp_expect_valid = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #0.1 rst_n = 1'b1;

    // initialize both through their write ports, back to back
    for (int addr = 0; addr < DEPTH; addr++) begin
      sp_req = 1'b1; sp_we = 1'b1; sp_addr = ADDR_W'(addr); sp_wdata = random_group_words();
      dp_we = 1'b1; dp_waddr = ADDR_W'(addr); dp_wdata = random_word();
      @(posedge clk);
      #0.1;
    end

    // random traffic; a narrow address window forces same-address collisions
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int unsigned window;
      window = (cycle < CYCLES / 2) ? DEPTH : 4;
      sp_req   = $urandom_range(3) != 0;
      sp_we    = $urandom_range(1);
      sp_addr  = ADDR_W'($urandom_range(window - 1));
      sp_wdata = random_group_words();
      dp_we    = $urandom_range(1);
      dp_re    = $urandom_range(3) != 0;
      dp_waddr = ADDR_W'($urandom_range(window - 1));
      dp_raddr = ADDR_W'($urandom_range(window - 1));
      dp_wdata = random_word();
      @(posedge clk);
      #0.1;
    end
    sp_req = 1'b0;
    dp_we = 1'b0;
    dp_re = 1'b0;
    repeat (2) @(posedge clk);
    check(saw_same_addr, "read and write of one address in one cycle seen");
    done = 1'b1;
  end

endmodule
