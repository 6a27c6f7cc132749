// ============================================================================
// bya_voter_tests_random.svh : random tests of the sensor voter
// ============================================================================

  task automatic run_random(input string name, output bit found);
    found = 1'b0;
  endtask
