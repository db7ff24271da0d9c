// =============================================================================
// tb_fce_nic_spec_path.svh : specification trace tests, frame path
// =============================================================================

function automatic bit spec_path_test_exists(string name);
  return 1'b0;
endfunction
