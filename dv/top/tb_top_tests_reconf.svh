// =============================================================================
// tb_top_tests_reconf.svh
// Top-level tests of mode changes and migration
// =============================================================================

task automatic run_test_reconf(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
