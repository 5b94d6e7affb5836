// =============================================================================
// tb_tests_order.svh : ordering, budget edge and isolation defects
// =============================================================================

task automatic run_order_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    default: handled = 1'b0;
  endcase
endtask
