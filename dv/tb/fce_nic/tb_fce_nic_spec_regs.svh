// =============================================================================
// tb_fce_nic_spec_regs.svh : specification trace tests, registers and queues
// =============================================================================

function automatic bit spec_regs_test_exists(string name);
  return 1'b0;
endfunction
