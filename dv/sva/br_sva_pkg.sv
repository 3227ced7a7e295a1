// Failure count shared by every bound checker
package br_sva_pkg;

  int unsigned failures = 0;
  string first_failure = "";

  // A failed assertion ends the run at once. The top-level testbench clears
  // this and polls the count every cycle instead, so that it can print its
  // summary first.
  bit stop_at_failure = 1'b1;

  function automatic void fail(string assertion, string detail = "");
    if (failures == 0) first_failure = assertion;
    failures++;
    if (detail == "") $error("%s failed", assertion);
    else $error("%s failed: %s", assertion, detail);
    if (stop_at_failure) $fatal(1, "stopped at the first failed assertion, %s", first_failure);
  endfunction

endpackage
