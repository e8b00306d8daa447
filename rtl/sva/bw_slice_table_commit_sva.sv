// Slice table commit checker

module bw_slice_table_commit_sva
  import bw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic next_ready_q,
    input tick_time_t next_start_q,
    input slice_ticks_t next_ticks,
    input tick_time_t next_end_q
);

  // The end formed at the set load is the start plus the length whenever an open can fire
  a_next_end_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    next_ready_q |-> next_end_q == next_start_q + TimeW'(next_ticks))
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_slice_table_commit bw_slice_table_commit_sva u_bw_slice_table_commit_sva (
    .clk(clk),
    .rst_n(rst_n),
    .next_ready_q(next_ready_q),
    .next_start_q(next_start_q),
    .next_ticks(next_set_q.slice_ticks),
    .next_end_q(next_end_q)
);
