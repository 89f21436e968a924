// ============================================================================
// mtsu_tb_tests_ref.svh : reference capture tests
// ============================================================================

  task automatic run_ref_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
