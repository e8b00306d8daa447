// Hit router armed commit start checker

module bw_hit_router_target_sva
  import bw_pkg::*;
  import bw_hit_router_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cursor_load,
    input logic cursor_step,
    input logic cursor_valid,
    input logic phase,
    input slice_id_t newest_id,
    input slice_id_t cursor_id,
    input logic [SliceIdW/2-1:0] cursor_id_high,
    input logic [SliceIdW/2-1:0] cursor_id_high_inc,
    input tick_time_t cursor_start,
    input slice_ticks_t cursor_ticks,
    input tick_time_t next_start,
    input tick_time_t [CursorCopies-1:0] cursor_start_copies,
    input logic known,
    input tick_time_t [CursorCopies-1:0] target_start_copies
);

  // Load the cursor ID one past the newest slice, and step it by one
  a_cursor_id_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    cursor_load |=> cursor_id == $past(newest_id) + 1'b1)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_cursor_id_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    cursor_step |=> cursor_id == $past(cursor_id) + 1'b1)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Keep the spare high half one above the other while the cursor is valid
  a_cursor_id_high_inc :
  assert property (@(posedge clk) disable iff (!rst_n)
    cursor_valid |-> cursor_id_high_inc == cursor_id_high + 1'b1)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Form the next start as the full sum of the start and the slice length wherever a step reads it
  a_next_start_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    cursor_valid && phase |-> next_start == cursor_start + tick_time_t'(cursor_ticks))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Keep every copy of the start for the heads equal to the start while the cursor is valid
  a_cursor_start_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    cursor_valid |-> cursor_start_copies == {CursorCopies{cursor_start}})
  else bw_sva_pkg::fail($sformatf("%m"));

  // Keep every copy of the target start equal once the target is known
  a_target_start_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    known |-> target_start_copies == {CursorCopies{target_start_copies[0]}})
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_hit_router_target bw_hit_router_target_sva u_bw_hit_router_target_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cursor_load(cursor_load),
    .cursor_step(cursor_step),
    .cursor_valid(cursor_valid_q),
    .phase(phase_q),
    .newest_id(rtr_target_newest_id),
    .cursor_id(cursor_id),
    .cursor_id_high(cursor_id_high_q),
    .cursor_id_high_inc(cursor_id_high_inc_q),
    .cursor_start(cursor_start_q),
    .cursor_ticks(cursor_ticks_q),
    .next_start(next_start),
    .cursor_start_copies(target_rtr_cursor_start),
    .known(known_q),
    .target_start_copies(target_start_q)
);
