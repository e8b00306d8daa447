// Formatter lane types

package bw_formatter_pkg;
  import bw_pkg::*;

  // Slice-relative window bounds run from 0 to 4,096 inclusive
  localparam int unsigned BoundW = TickW + 1;
  localparam int unsigned PageHitsW = $clog2(HitsPerPage + 1);

  // Record items, two to a beat
  localparam int unsigned ItemW = HitWordW;

  // Chains walked at once by a lane, enough to cover the read latency
  localparam int unsigned WalkChases = 8;
  localparam int unsigned ChaseW = $clog2(WalkChases);

  typedef logic [BoundW-1:0] bound_t;
  typedef logic [PageHitsW-1:0] page_hits_t;
  typedef logic [ChaseW-1:0] chase_t;

  // Hits kept from one chain (lo <= tick < hi), each rewritten to tick - rebase
  typedef struct packed {
    bound_t lo;
    bound_t hi;
    tick_t  rebase;
  } window_t;

  localparam window_t WholeSlice = '{lo: '0, hi: BoundW'(MaxSliceTicks), rebase: '0};

  // One chain to walk, or a covered slice without one. A dropped chain of a truncated slice is
  // read for its hit count only.
  typedef struct packed {
    link_t link;
    slot_t slot;
    logic has_chain;
    logic link_last;
    logic drop;
    window_t window;
  } pair_t;

  // Page read tag
  typedef struct packed {
    chase_t chase;
    logic expects_next;
    page_hits_t hits;
    link_t link;
    window_t window;
  } page_tag_t;

  // Page in the lane buffers
  typedef struct packed {
    logic data_bad;
    logic desc_bad;
    logic chain_end;
    logic chain_last;
    page_hits_t hits;
    window_t window;
  } page_info_t;

  // Block job
  typedef struct packed {
    link_t link;
    logic [ChainHitsW-1:0] hits;
    logic desc_bad;
    logic has_pages;
    logic link_last;
  } block_job_t;

  // Slots of a page whose hits lie inside the window
  function automatic logic [HitsPerPage-1:0] page_keep_mask(
      input page_data_t data, input page_hits_t hits, input bound_t lo, input bound_t hi);
    tick_t tick;
    logic [HitsPerPage-1:0] mask;
    for (int slot = 0; slot < HitsPerPage; slot++) begin
      tick = data[slot*HitWordW+PayloadW+:TickW];
      mask[slot] = PageHitsW'(slot) < hits && BoundW'(tick) >= lo && BoundW'(tick) < hi;
    end
    return mask;
  endfunction

endpackage
