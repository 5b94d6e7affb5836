// =============================================================================
// tb_unit_report.svh : unit test error count and verdict line
// =============================================================================
// Included in the body of a unit testbench module, which counts cycle and
// sets test_name before the test runs.

  localparam int REPORT_ERRORS = 10;

  string  test_name;
  int     errors;
  string  first_error;
  longint cycle;

  function automatic void fail(string reason);
    if (errors == 0) begin
      first_error = $sformatf("cycle %0d: %s", cycle, reason);
    end
    errors++;
    if (errors <= REPORT_ERRORS) begin
      $display("ERROR cycle %0d: %s", cycle, reason);
    end
  endfunction

  // The verdict line that dv/unit/run_tests.sh reads
  function automatic void report();
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s %0d errors, first at %s", test_name, errors, first_error);
    end
  endfunction
