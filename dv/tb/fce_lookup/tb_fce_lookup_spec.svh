// =============================================================================
// tb_fce_lookup_spec.svh : specification trace tests
// =============================================================================

function automatic bit spec_test_exists(string name);
  return 1'b0;
endfunction
