// Assertion failure count

package bw_sva_pkg;

  // Failed concurrent assertions of the whole run, read by every test verdict
  int unsigned failures = 0;

  // Count a failed assertion and report where it failed
  function automatic void fail(string where);
    failures++;
    $error("assertion failed in %s", where);
  endfunction

endpackage
