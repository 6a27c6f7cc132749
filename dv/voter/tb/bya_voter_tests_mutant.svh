// ============================================================================
// bya_voter_tests_mutant.svh : directed tests that kill voter mutants
// ============================================================================

// These lines stand inside run_test, after the other selections, so every
// test is written out in its case item.
if (!found) begin
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
end
