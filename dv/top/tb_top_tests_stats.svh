// =============================================================================
// tb_top_tests_stats.svh
// Top-level tests of the statistics counters
// =============================================================================

task automatic run_test_stats(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
