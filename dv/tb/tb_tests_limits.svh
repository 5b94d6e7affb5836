// =============================================================================
// tb_tests_limits.svh : mode switches, refresh order and legal limits
// =============================================================================

task automatic run_limits_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    default: handled = 1'b0;
  endcase
endtask
