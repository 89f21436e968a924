// ============================================================================
// mtsu_tb_tests_servo.svh : servo tests
// ============================================================================

  task automatic run_servo_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
