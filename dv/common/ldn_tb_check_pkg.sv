// Testbench check tally

package ldn_tb_check_pkg;

  int unsigned passed = 0;
  int unsigned failed = 0;

  // Compare one value and keep the tally
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endfunction

endpackage
