// ============================================================================
// bya_tb_tests_reqpath.svh : top-level tests, request-path upsets
// ============================================================================

  task run_test_reqpath(string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
