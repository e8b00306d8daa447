// Slice table slots checker

module bw_slice_table_slots_sva
  import bw_pkg::*;
  import bw_slice_table_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rec_load,
    input logic slice_skip,
    input logic event_load,
    input logic [ReadersW-1:0] slot_readers[NumSlots]
);

  // One record loads at a time, and no slice is passed over while its record loads
  a_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(rec_load && event_load))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_skip_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(rec_load && slice_skip))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Reader counts never wrap
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_readers
    a_readers_below_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) slot_readers[slot] != '1)
    else bw_sva_pkg::fail($sformatf("%m"));
  end

endmodule

bind bw_slice_table_slots bw_slice_table_slots_sva u_bw_slice_table_slots_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rec_load(rec_load),
    .slice_skip(slice_skip),
    .event_load(event_load),
    .slot_readers(slot_readers_q)
);
