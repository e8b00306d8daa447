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


  // Two picks of a round robin over the links, one-hot
  typedef struct packed {
    logic first_valid;
    logic second_valid;
    link_mask_t first;
    link_mask_t second;
  } link_picks_t;

  // Find the two lowest requesters from prefix counts, so the search grows with the log of the
  // link count
  function automatic link_picks_t lowest_two(input link_mask_t requests);
    link_mask_t  one;
    link_mask_t  two;
    link_mask_t  one_next;
    link_mask_t  two_next;
    link_picks_t picks;

    one = requests;
    two = '0;
    for (int span = 1; span < NumLinks; span = span * 2) begin
      one_next = one;
      two_next = two;
      for (int link = span; link < NumLinks; link++) begin
        one_next[link] = one[link] || one[link-span];
        two_next[link] = two[link] || two[link-span] || (one[link] && one[link-span]);
      end
      one = one_next;
      two = two_next;
    end

    picks.first_valid = one[NumLinks-1];
    picks.second_valid = two[NumLinks-1];
    picks.first[0] = requests[0];
    picks.second[0] = 1'b0;
    for (int link = 1; link < NumLinks; link++) begin
      picks.first[link]  = requests[link] && !one[link-1];
      picks.second[link] = requests[link] && one[link-1] && !two[link-1];
    end
    return picks;
  endfunction

  // Pick two requesters in wrapped order from the pointer
  function automatic link_picks_t round_robin_two(input link_mask_t requests, input link_t pointer);
    link_mask_t  from_pointer;
    link_picks_t upper;
    link_picks_t lower;
    link_picks_t grants;

    for (int link = 0; link < NumLinks; link++) begin
      from_pointer[link] = link_t'(link) >= pointer;
    end
    upper = lowest_two(requests & from_pointer);
    lower = lowest_two(requests & ~from_pointer);

    grants.first_valid = upper.first_valid || lower.first_valid;
    grants.second_valid = upper.second_valid || (upper.first_valid && lower.first_valid) ||
        lower.second_valid;
    if (upper.second_valid) begin
      grants.first  = upper.first;
      grants.second = upper.second;
    end else if (upper.first_valid) begin
      grants.first  = upper.first;
      grants.second = lower.first;
    end else begin
      grants.first  = lower.first;
      grants.second = lower.second;
    end
    return grants;
  endfunction

  // Number of the link a one-hot mask names
  function automatic link_t link_index(input link_mask_t onehot);
    link_t index;

    index = '0;
    for (int link = 0; link < NumLinks; link++) begin
      if (onehot[link]) begin
        index = index | link_t'(link);
      end
    end
    return index;
  endfunction

  // Pointer past the last pick taken. Rotating the one-hot pick wraps the last link to link 0.
  function automatic link_t pointer_after(input link_mask_t last);
    return link_index({last[NumLinks-2:0], last[NumLinks-1]});
  endfunction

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

  // Offset and flags, classify stage input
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

endpackage
