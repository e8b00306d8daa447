// Time base checker

module bw_timebase_sva
  import bw_pkg::*;
#(
    localparam int unsigned PhaseW = $clog2(CyclesPerTick),
    localparam int unsigned HalfW = TimeW / 2
) (
    input logic clk,
    input logic rst_n,

    input logic cfg_tbase_load,
    input logic time_valid_s2,
    input logic [PhaseW-1:0] phase_q,
    input tick_time_t local_time_q,
    input logic tick_q,
    input logic [HalfW:0] local_low_inc_q,
    input logic [HalfW-1:0] local_high_inc_q
);

  // The tick flag marks the last cycle of the tick
  a_tick_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tick_q == (phase_q == PhaseW'(CyclesPerTick - 1)))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(phase_q) < CyclesPerTick)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The halves added a cycle ahead are current whenever the tick can take them
  a_increment_current :
  assert property (@(posedge clk) disable iff (!rst_n)
                   phase_q != '0 |->
                   local_low_inc_q == {1'b0, local_time_q[HalfW-1:0]} + 1'b1 &&
                   local_high_inc_q == local_time_q[TimeW-1:HalfW] + 1'b1)
  else bw_sva_pkg::fail($sformatf("%m"));

  // A tick with no load advances local time by one
  a_tick_advances :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tick_q && !cfg_tbase_load && !time_valid_s2 |=>
                   local_time_q == $past(local_time_q) + 1'b1)
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_timebase bw_timebase_sva u_bw_timebase_sva (
    .clk(clk),
    .rst_n(local_rst_n),
    .cfg_tbase_load(cfg_tbase_load),
    .time_valid_s2(time_valid_s2),
    .phase_q(phase_q),
    .local_time_q(local_time_q),
    .tick_q(tick_q),
    .local_low_inc_q(local_low_inc_q),
    .local_high_inc_q(local_high_inc_q)
);
