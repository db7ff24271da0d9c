// =============================================================================
// inv_gls_reset_check.sv : reset from unknown state and ID read
// =============================================================================

`timescale 1ns / 1ps

module inv_gls_reset_check
  import inv_reg_pkg::*;
#(
    parameter int unsigned CONTROLS = 1
) (
    output logic                clk_o,
    output logic                rst_no,
    input  logic [CONTROLS-1:0] controls_i,
    output logic                arvalid_o,
    input  logic                arready_i,
    output logic [  ADDR_W-1:0] araddr_o,
    input  logic                rvalid_i,
    input  logic [        31:0] rdata_i,
    input  logic [         1:0] rresp_i
);

  localparam int PERIOD = 10;
  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 200;
  localparam int WATCHDOG = 100;

  initial clk_o = 1'b0;
  always #(PERIOD / 2) clk_o = ~clk_o;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int checks = 0;
  int errors = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  task automatic check_controls();
    check(^controls_i !== 1'bx, $sformatf("control outputs unknown: %b", controls_i));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int cycles;

    rst_no = 1'b0;
    arvalid_o = 1'b0;
    araddr_o = '0;

    // reset from unknown state
    repeat (RESET_CYCLES) begin
      @(negedge clk_o);
      check_controls();
    end
    rst_no = 1'b1;

    // idle after reset
    repeat (IDLE_CYCLES) begin
      @(negedge clk_o);
      check_controls();
    end

    // identification register, inputs driven at the falling edge and
    // sampled 1 ns later
    @(negedge clk_o);
    arvalid_o = 1'b1;
    araddr_o  = REG_ID;
    #1;
    cycles = 0;
    while (arready_i !== 1'b1 && cycles < WATCHDOG) begin
      @(negedge clk_o);
      #1;
      cycles++;
    end
    check(arready_i === 1'b1, "read address not accepted");
    @(negedge clk_o);
    arvalid_o = 1'b0;
    #1;
    cycles = 0;
    while (rvalid_i !== 1'b1 && cycles < WATCHDOG) begin
      check_controls();
      @(negedge clk_o);
      #1;
      cycles++;
    end
    check(rvalid_i === 1'b1, "no read response");
    check(rdata_i === ID_VALUE, $sformatf("ID read %h, expected %h", rdata_i, ID_VALUE));
    check(rresp_i === 2'b00, $sformatf("ID read response %b", rresp_i));

    repeat (8) begin
      @(negedge clk_o);
      check_controls();
    end

    if (errors == 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

endmodule
