// Testbench cover point instance

`timescale 1ps / 1ps

module bw_tb_cover (
    input logic clk
);
  import bw_tb_pkg::*;
  import bw_cover_pkg::*;

  bw_cover points;

  // Join the first environment a test builds
  initial begin
    points = new();
    while (bw_env::last_built == null) @(posedge clk);
    points.attach(bw_env::last_built);
  end
endmodule
