// =============================================================================
// tb_dispatch.svh : test processes started by name
// =============================================================================

  bit start_test    = 1'b0;
  bit test_found    = 1'b0;
  bit test_finished = 1'b0;

// =============================================================================
// Test processes
// =============================================================================
// Every test runs in an initial process of its own. Verilator compiles a
// process into one C++ function with its tasks inlined, and a single process
// that calls every test takes the C++ compiler several times longer.
`define TB_TEST_STEPS(name, steps) \
  initial begin \
    wait (start_test); \
    if (test_name == `"name`") begin \
      test_found = 1'b1; \
      steps \
      test_finished = 1'b1; \
    end \
  end

`define TB_TEST(name) `TB_TEST_STEPS(name, test_``name();)

// =============================================================================
// Test start
// =============================================================================
// The test processes compare their names in the time step in which
// start_test is set, so test_found is read one time step later.
`define TB_RUN_TEST \
  start_test = 1'b1; \
  #1; \
  if (test_found) wait (test_finished);
