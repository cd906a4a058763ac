// =============================================================================
// tb_top_tests_gate.svh
// Top-level tests of the time-aware gates
// =============================================================================

task automatic run_test_gate(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
