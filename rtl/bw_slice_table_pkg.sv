// Slice table types

package bw_slice_table_pkg;
  import bw_pkg::*;

  localparam int unsigned ReadersW = 3;
  localparam int unsigned SliceIdHalfW = SliceIdW / 2;

  typedef enum logic [2:0] {
    SLOT_FREE = 3'd0,
    SLOT_OPEN = 3'd1,
    SLOT_CLOSING = 3'd2,
    SLOT_COMPLETE = 3'd3,
    SLOT_DISPATCHED = 3'd4,
    SLOT_RELEASING = 3'd5
  } slot_state_e;

  // Written once, when the slice opens
  typedef struct packed {
    slice_id_t slice_id;
    tick_time_t start;
    epoch_t epoch;
    cfg_set_t set;
  } slot_info_t;

  // Step a slice ID in two halves, the upper one chosen by the carry out of the lower, so that
  // no 32-bit carry chain is built
  function automatic slice_id_t slice_id_step(slice_id_t id);
    logic [SliceIdHalfW-1:0] lower;
    logic [SliceIdW-SliceIdHalfW-1:0] upper;
    lower = id[SliceIdHalfW-1:0] + 1'b1;
    upper = id[SliceIdW-1:SliceIdHalfW] + 1'b1;
    return {(&id[SliceIdHalfW-1:0]) ? upper : id[SliceIdW-1:SliceIdHalfW], lower};
  endfunction

  // Whether one slice ID is the one after another, without forming the increment. Where it is,
  // each bit of the later ID is the earlier one's bit toggled by the carry into it, and that
  // carry is set exactly where the bit below is set in the earlier ID and clear in the later.
  function automatic logic slice_id_follows(slice_id_t earlier, slice_id_t later);
    slice_id_t carry;
    carry[0] = 1'b1;
    for (int bit_index = 1; bit_index < SliceIdW; bit_index++) begin
      carry[bit_index] = earlier[bit_index-1] && !later[bit_index-1];
    end
    return (earlier ^ later) == carry;
  endfunction

endpackage
