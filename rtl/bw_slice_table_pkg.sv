// Slice table types

package bw_slice_table_pkg;
  import bw_pkg::*;

  localparam int unsigned ReadersW = 3;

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

endpackage
