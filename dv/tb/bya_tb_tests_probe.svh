// ============================================================================
// bya_tb_tests_probe.svh : top-level tests, corner probes
// ============================================================================

  task run_test_probe(string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
