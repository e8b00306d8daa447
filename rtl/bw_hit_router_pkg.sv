// Hit router types

package bw_hit_router_pkg;
  import bw_pkg::*;

  localparam int unsigned RouterLanes = 2;
  localparam int unsigned WindowCountW = $clog2(MaxDepth + 1);

  // Entries of the output buffer, which absorbs every item granted before page assembly stopped
  localparam int unsigned SkidEntries = 6;
  localparam int unsigned SkidCountW = $clog2(SkidEntries + 1);

  // Copies of the commit search start, each compared with the heads of its own group of links
  localparam int unsigned CursorCopies = 3;
  localparam int unsigned CursorGroupLinks = NumLinks / CursorCopies;

  typedef logic [WindowCountW-1:0] window_count_t;
  typedef logic [SkidCountW-1:0] skid_count_t;

  // Part compares of one time against another, registered ahead of the join
  typedef struct packed {
    logic high_after;
    logic high_equal;
    logic middle_after;
    logic middle_equal;
    logic low_after;
  } time_order_t;

  // Window copy entry
  typedef struct packed {
    slot_t slot;
    tick_time_t start;
    slice_ticks_t ticks;
    link_mask_t link_mask;
    logic truncated;
  } window_slice_t;


  // Granted item, subtract stage input
  typedef struct packed {
    rtr_kind_e kind;
    link_t link;
    slot_t close_slot;
    tick_time_t tick_time;
    payload_t payload;
    logic started;
    logic running;
    logic wait_drop;
  } grant_item_t;

  // Classify stage input
  typedef struct packed {
    rtr_kind_e kind;
    link_t link;
    slot_t close_slot;
    tick_time_t tick_time;
    payload_t payload;
    offset_t offset;
    logic before_window;
    logic beyond_window;
    logic chain_valid;
    tick_time_t chain_start;
    logic prerun;
    logic running;
    logic wait_drop;
  } offset_item_t;

  // Selected slice, outcome stage input
  typedef struct packed {
    rtr_kind_e kind;
    link_t link;
    slot_t close_slot;
    tick_time_t tick_time;
    payload_t payload;
    offset_t offset;
    logic before_window;
    logic beyond_window;
    logic behind_chain;
    logic prerun;
    logic running;
    logic wait_drop;
    logic [MaxDepth-1:0] select;
    logic [MaxDepth-1:0] in_mask;
  } class_item_t;

  // Compare two times in parts
  function automatic time_order_t time_order(input tick_time_t value, input tick_time_t bound);
    time_order_t order;
    order.high_after = value[TimeW-1-:TimePartW] > bound[TimeW-1-:TimePartW];
    order.high_equal = value[TimeW-1-:TimePartW] == bound[TimeW-1-:TimePartW];
    order.middle_after = value[2*TimePartW-1-:TimePartW] > bound[2*TimePartW-1-:TimePartW];
    order.middle_equal = value[2*TimePartW-1-:TimePartW] == bound[2*TimePartW-1-:TimePartW];
    order.low_after = value[TimePartW-1:0] > bound[TimePartW-1:0];
    return order;
  endfunction

  // Join the parts into value > bound
  function automatic logic time_after(input time_order_t order);
    return order.high_after ||
        (order.high_equal && (order.middle_after || (order.middle_equal && order.low_after)));
  endfunction

endpackage
