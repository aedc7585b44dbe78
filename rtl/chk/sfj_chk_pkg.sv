// Checker failure count
package sfj_chk_pkg;

  int unsigned failures = 0;

  // Count and report a failed assertion
  // Action blocks call this in place of $error, because Verilator stops the
  // run at the first $error and the testbench would give no verdict.
  function automatic void assertion_failed(input string scope, input string detail = "");
    failures++;
    if (detail == "") $display("ERROR: %0t: assertion %s failed", $realtime, scope);
    else $display("ERROR: %0t: assertion %s failed: %s", $realtime, scope, detail);
  endfunction

endpackage
