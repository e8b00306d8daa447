// Reset start for unit testbenches

// Drive rst_n high for a moment and then low, before the first clock edge. A run can start with
// rst_n already at 0 (a two-state or random start), and the asynchronous resets then see no
// falling edge, so the reset stages would keep their start values up to the first clock edge.
task automatic start_reset();
  rst_n = 1'b1;
  #(100ps);
  rst_n = 1'b0;
endtask
