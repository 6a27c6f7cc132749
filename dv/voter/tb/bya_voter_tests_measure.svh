// ============================================================================
// bya_voter_tests_measure.svh : latency and frame period measurements
// ============================================================================

  task automatic run_measure(input string name, output bit found);
    found = 1'b0;
  endtask
