// Test dispatch

// Run one test from an initial block of its own once the testbench is configured.
// The model that Verilator builds inlines each task a process calls into that
// process's function, so one process per test keeps those functions small.
`define TBL_TEST(NAME, CALL) \
  initial begin \
    wait (configured); \
    if (test_name == NAME) begin \
      tests_started++; \
      CALL; \
      finish(""); \
    end \
  end

// Fail a test name that no dispatch line takes
`define TBL_TEST_UNKNOWN \
  initial begin \
    wait (configured); \
    #1; \
    if (tests_started == 0) begin \
      $display("%s: FAIL (unknown test)", test_name); \
      $fatal(1, "unknown test %s", test_name); \
    end \
  end
