// =============================================================================
// tb_top_tests_integ.svh
// Top-level tests of error repair and rebuild
// =============================================================================

task automatic run_test_integ(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
