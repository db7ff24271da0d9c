// =============================================================================
// tb_fce_nic_spec_age.svh : specification trace tests, commands, counters and aging
// =============================================================================

function automatic bit spec_age_test_exists(string name);
  return 1'b0;
endfunction
