// =============================================================================
// inv_tb_pkg.sv : helpers shared by the unit testbenches
// =============================================================================

package inv_tb_pkg;

  import inv_pkg::BEAT_W;

  function automatic logic [BEAT_W-1:0] rand_beat();
    logic [BEAT_W-1:0] value;
    for (int i = 0; i < BEAT_W / 32; i++) begin
      value[32*i+:32] = $urandom();
    end
    return value;
  endfunction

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
