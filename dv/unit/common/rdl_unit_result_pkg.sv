// Unit testbench result line

package rdl_unit_result_pkg;

  // Print the one result line that the unit targets look for
  function automatic void report_result(string name, int errors, string gap);
    if (errors != 0) begin
      $display("TEST %s FAIL %0d mismatches", name, errors);
    end else if (gap != "") begin
      $display("TEST %s FAIL %s", name, gap);
    end else begin
      $display("TEST %s PASS", name);
    end
  endfunction

endpackage
