// =============================================================================
// tb_checks.svh : check counters of the control unit testbenches
// =============================================================================

  int unsigned     checks;
  int unsigned     errors;
  longint unsigned cycle;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 10) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction
