// =============================================================================
// inv_tb_pkg.sv : verdict shared by the unit testbenches
// =============================================================================

package inv_tb_pkg;

  // a run without a single check fails as well
  function automatic void report_verdict(input int unsigned checks, input int unsigned errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  endfunction

endpackage
