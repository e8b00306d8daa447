// Assertion failure count

package bw_sva_pkg;

  // Failures printed in full, and the count at which the run is ended
  localparam int unsigned PrintLimit = 20;
  localparam int unsigned StopLimit = 10_000;

  // Failed concurrent assertions of the whole run, read by every test verdict
  int unsigned failures = 0;

  // Count a failed assertion and report where it failed. A fault that fails an assertion in
  // every cycle would otherwise write gigabytes of log, so later failures are only counted and
  // the run ends once the count is past any use.
  function automatic void fail(string where);
    failures++;
    if (failures <= PrintLimit) $error("assertion failed in %s", where);
    if (failures == PrintLimit) $display("bw_sva_pkg: further assertion failures are counted only");
    if (failures == StopLimit) $fatal(1, "bw_sva_pkg: %0d assertion failures, run ended", failures);
  endfunction

endpackage
