// Hit router window copy checker

module bw_hit_router_window_sva
  import bw_pkg::*;
  import bw_hit_router_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic open_pending,
    input logic open_pending_port,
    input tick_time_t open_start,
    input slice_ticks_t open_ticks,
    input tick_time_t open_end,
    input logic oldest_valid,
    input tick_time_t oldest_start,
    input tick_time_t base,
    input tick_time_t window_end
);

  // Join the parts of an opened slice's end to the full sum wherever the window takes it
  a_open_end_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_pending |-> open_end == open_start + tick_time_t'(open_ticks))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Match the port copy of the pending open to the window's own
  a_open_pending_port_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_pending_port == open_pending)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Keep the base at the oldest slice's start, or at the window end while no slice is open
  a_base_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    base == (oldest_valid ? oldest_start : window_end))
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_hit_router_window bw_hit_router_window_sva u_bw_hit_router_window_sva (
    .clk(clk),
    .rst_n(rst_n),
    .open_pending(open_pending_q),
    .open_pending_port(open_pending_port_q),
    .open_start(open_q.start),
    .open_ticks(open_q.ticks),
    .open_end(open_end),
    .oldest_valid(slice_valid_q[0]),
    .oldest_start(window_q[0].start),
    .base(base_q),
    .window_end(end_q)
);
