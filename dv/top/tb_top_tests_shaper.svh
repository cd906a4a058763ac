// =============================================================================
// tb_top_tests_shaper.svh
// Top-level tests of shaping
// =============================================================================

task automatic run_test_shaper(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
