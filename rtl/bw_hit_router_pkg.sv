// Hit router types

package bw_hit_router_pkg;
  import bw_pkg::*;

  localparam int unsigned RouterLanes = 2;
  localparam int unsigned WindowCountW = $clog2(MaxDepth + 1);

  // Entries of the output buffer, which absorbs every item granted before page assembly stopped
  localparam int unsigned SkidEntries = 6;
  localparam int unsigned SkidCountW = $clog2(SkidEntries + 1);

  typedef logic [WindowCountW-1:0] window_count_t;
  typedef logic [SkidCountW-1:0] skid_count_t;

  // One open slice of the router's window copy
  typedef struct packed {
    slot_t slot;
    tick_time_t start;
    slice_ticks_t ticks;
    link_mask_t link_mask;
    logic truncated;
  } window_slice_t;

endpackage
