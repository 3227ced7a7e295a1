// Failure count shared by every bound checker
package br_sva_pkg;

  int unsigned failures = 0;
  string first_failure = "";

  // The testbench polls the count every cycle and ends the run, because
  // some simulators carry on after a failed assertion.
  function automatic void fail(string assertion, string detail = "");
    if (failures == 0) first_failure = assertion;
    failures++;
    if (detail == "") $error("%s failed", assertion);
    else $error("%s failed: %s", assertion, detail);
  endfunction

endpackage
