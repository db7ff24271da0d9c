// =============================================================================
// tb_cycles.svh : cycle event and watchdog of the control unit testbenches
// =============================================================================

  event cycle_ev;
  bit   release_reset;

  task automatic start_cycle();
    @(negedge clk);
    if (release_reset) begin
      rst_n         = 1'b1;
      release_reset = 1'b0;
    end
  endtask

  task automatic end_cycle();
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    ->cycle_ev;
  endtask

  task automatic step();
    @(cycle_ev);
  endtask

  task automatic run_cycles(input longint unsigned count);
    repeat (count) step();
  endtask
