// Birdwing-TSB shared definitions

package bw_pkg;

  // Block dimensions
  localparam int unsigned NumLinks = 24;
  localparam int unsigned LinkW = 5;
  localparam int unsigned NumUplinks = 4;
  localparam int unsigned UplinkW = 2;
  localparam int unsigned NumSlots = 32;
  localparam int unsigned SlotW = 5;
  localparam int unsigned MaxDepth = 16;
  localparam int unsigned DepthW = 5;
  localparam int unsigned CyclesPerTick = 15;

  // Flops between the synchronized core reset and each unit's logic
  localparam int unsigned ResetStages = 2;

  // Time and slices
  localparam int unsigned TimeW = 48;
  localparam int unsigned TimestampW = 24;
  localparam int unsigned OffsetW = 16;
  localparam int unsigned TickW = 12;
  localparam int unsigned SliceTicksW = 13;
  localparam int unsigned MinSliceTicks = 16;
  localparam int unsigned MaxSliceTicks = 4096;
  localparam int unsigned SliceIdW = 32;
  localparam int unsigned EpochW = 16;
  localparam int unsigned TriggerTicksW = 10;
  localparam int unsigned PendingTriggers = 64;
  localparam int unsigned TriggerLatencyW = 16;

  // Receiver limits
  localparam int unsigned PlausibleAheadTicks = 4096;
  localparam int unsigned PlausibleBehindTicks = 65536;
  localparam int unsigned FrameMaxHits = 16;
  localparam int unsigned FrameHitCountW = 5;
  localparam int unsigned HitOffsetW = 8;
  localparam int unsigned LockGoodWords = 4;
  localparam int unsigned LockBadEvents = 4;
  localparam int unsigned RxFifoDepth = 128;

  // Hits and pages
  localparam int unsigned PayloadW = 19;
  localparam int unsigned HitWordW = 32;
  localparam int unsigned HitsPerPage = 16;
  localparam int unsigned PageDataW = HitsPerPage * HitWordW;
  localparam int unsigned NumPages = 8192;
  localparam int unsigned PageW = 13;
  localparam int unsigned PageCountW = 14;
  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankW = 2;
  localparam int unsigned RowsPerBank = 2048;
  localparam int unsigned RowW = 11;
  localparam int unsigned ChainPagesW = 12;
  localparam int unsigned ChainHitsW = 16;
  localparam int unsigned ReadyQueueDepth = 16;

  // Fewest edges from a lane read's transfer edge to the edge that samples its response
  localparam int unsigned BmReadLatency = 6;

  // Uplink beats
  localparam int unsigned BeatW = 64;

  // Front-end word types, bits [31:28] of a control word
  localparam logic [3:0] FeTypeHeader = 4'hA;
  localparam logic [3:0] FeTypeIdle = 4'h5;
  localparam logic [3:0] FeTypeTrailer = 4'hE;

  // Output record item codes, bits [31:28] of a control item
  localparam logic [3:0] RecCodeHeader = 4'hF;
  localparam logic [3:0] RecCodeLink = 4'hC;
  localparam logic [3:0] RecCodePad = 4'hD;
  localparam logic [3:0] RecCodeTrailer = 4'hE;
  localparam logic [7:0] RecFormatVersion = 8'h03;
  localparam int unsigned RecHeaderItems = 8;

  typedef logic [LinkW-1:0] link_t;
  typedef logic [NumLinks-1:0] link_mask_t;
  typedef logic [UplinkW-1:0] uplink_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [SlotW:0] slot_count_t;
  typedef logic [NumSlots-1:0] slot_mask_t;
  typedef logic [DepthW-1:0] depth_t;
  typedef logic [TimeW-1:0] tick_time_t;
  typedef logic [TimestampW-1:0] timestamp_t;
  typedef logic [OffsetW-1:0] offset_t;
  typedef logic [TickW-1:0] tick_t;
  typedef logic [SliceTicksW-1:0] slice_ticks_t;
  typedef logic [SliceIdW-1:0] slice_id_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef logic [TriggerTicksW-1:0] trigger_ticks_t;
  typedef logic [PayloadW-1:0] payload_t;
  typedef logic [PageW-1:0] page_t;
  typedef logic [PageCountW-1:0] page_count_t;
  typedef logic [PageDataW-1:0] page_data_t;

  typedef enum logic {
    MODE_STREAMING = 1'b0,
    MODE_TRIGGERED = 1'b1
  } mode_e;

  typedef enum logic {
    POLICY_HOLD = 1'b0,
    POLICY_TRUNCATE = 1'b1
  } policy_e;

  // Receiver to router
  typedef enum logic {
    ITEM_HIT = 1'b0,
    ITEM_MARKER = 1'b1
  } item_kind_e;

  typedef struct packed {
    item_kind_e kind;
    tick_time_t tick_time;
    payload_t   payload;
  } rx_item_t;

  // Receiver counters, free-running and wrapping
  typedef struct packed {
    logic [31:0] frames;
    logic [31:0] hits;
    logic [15:0] crc_errors;
    logic [15:0] framing_errors;
    logic [15:0] lock_losses;
    logic [15:0] timestamp_errors;
    logic [15:0] overflows;
    logic locked;
  } rx_counters_t;

  // Receiver error events, one cycle each
  typedef struct packed {
    logic crc_error;
    logic framing_error;
    logic lock_loss;
    logic timestamp_error;
    logic overflow;
  } rx_events_t;

  // Link age in cycles, receiver to watermark tracker, and the silence that must go with it
  localparam int unsigned AgeW = 32;
  localparam int unsigned SilenceLimit = 1024;
  typedef logic [AgeW-1:0] age_t;

  // Cycles a link must also have had no item in its receiver buffer or router head register
  // before it is declared dead. Eight puts the death 11 cycles after the last grant, behind the
  // watermark close that the last item's own time decides 9 cycles after its grant, so that
  // slice never lists the link as dead, and the close token of a slice that only the death lets
  // close enters the router 16 cycles after the grant, behind the item.
  localparam int unsigned PendingClearCycles = 8;

  // Window events, slice table to router
  typedef struct packed {
    slot_t slot;
    slice_id_t slice_id;
    tick_time_t start;
    slice_ticks_t ticks;
    link_mask_t link_mask;
    logic truncated;
  } win_open_t;

  // Window view tag, slice table to router and back with a slide request
  localparam int unsigned WindowTagW = 4;
  typedef logic [WindowTagW-1:0] window_tag_t;

  // A far slide request stands for this many opens of the newest slice's length
  localparam int unsigned FarShift = 3;
  localparam int unsigned FarSlices = 1 << FarShift;
  typedef logic [FarShift:0] far_count_t;

  // Router drop reasons
  typedef enum logic [2:0] {
    DROP_NONE = 3'd0,
    DROP_STALE = 3'd1,
    DROP_MASKED = 3'd2,
    DROP_TRUNCATED = 3'd3,
    DROP_PRERUN = 3'd4
  } drop_e;

  // Per-item outcome, router and page assembly to monitor
  typedef struct packed {
    link_t link;
    drop_e outcome;
  } hit_event_t;

  // Router to page assembly
  typedef enum logic [1:0] {
    RTR_HIT = 2'd0,
    RTR_MARKER = 2'd1,
    RTR_CLOSE = 2'd2
  } rtr_kind_e;

  typedef struct packed {
    rtr_kind_e kind;
    link_t link;
    slot_t slot;
    tick_t tick;
    payload_t payload;
  } rtr_item_t;

  // Link time for the watermark tracker
  typedef struct packed {
    link_t link;
    tick_time_t tick_time;
  } link_time_t;

  // Page descriptor, the (39,32) codeword of a row
  typedef struct packed {
    logic next_valid;
    page_t next_page;
    logic [FrameHitCountW-1:0] hit_count;
    tick_t first_tick;
    logic spare;
  } page_desc_t;

  // Chain descriptor, one per slot and link
  typedef struct packed {
    page_t head;
    page_t tail;
    logic [ChainPagesW-1:0] pages;
    logic [ChainHitsW-1:0] hits;
  } chain_desc_t;

  localparam int unsigned ChainDescW = $bits(chain_desc_t);

  // Page assembly to buffer manager, one ordered write path. A chain's last
  // page carries its chain descriptor in one WR_LAST write. Code 1 is unused.
  typedef enum logic [1:0] {
    WR_PAGE  = 2'd0,
    WR_FLUSH = 2'd2,
    WR_LAST  = 2'd3
  } wr_kind_e;

  typedef struct packed {
    wr_kind_e kind;
    page_t page;
    page_data_t data;
    page_desc_t desc;
    slot_t slot;
    link_t link;
    chain_desc_t chain;
  } wr_req_t;

  // Release request, slice table to buffer manager
  typedef struct packed {
    slot_t slot;
    link_mask_t chain_mask;
    link_mask_t poison_mask;
  } release_req_t;

  // Formatter lane reads
  typedef enum logic {
    RD_CHAIN = 1'b0,
    RD_PAGE  = 1'b1
  } rd_kind_e;

  typedef struct packed {
    rd_kind_e kind;
    slot_t slot;
    link_t link;
    page_t page;
  } rd_req_t;

  typedef struct packed {
    rd_kind_e kind;
    chain_desc_t chain;
    page_data_t data;
    page_desc_t desc;
    logic [HitsPerPage/2-1:0] data_uncorrectable;
    logic desc_uncorrectable;
    logic data_corrected;
    logic desc_corrected;
  } rd_rsp_t;

  // Buffer occupancy and error reporting
  typedef struct packed {
    page_count_t used;
    page_count_t free;
    page_count_t lost;
  } occupancy_t;

  typedef struct packed {
    logic  corrected;
    logic  uncorrectable;
    page_t page;
  } ecc_event_t;

  // Record flags, in the trailer and in the header
  typedef struct packed {
    logic ecc_uncorrectable;
    logic ecc_corrected;
    logic trigger_overflow;
    logic clipped;
    logic run_stop;
    logic forced;
    logic closed_by_depth;
    logic truncated;
  } rec_flags_t;

  // Parameter set of one epoch
  typedef struct packed {
    slice_ticks_t slice_ticks;
    depth_t depth;
    link_mask_t link_mask;
    mode_e mode;
    trigger_ticks_t trigger_before;
    trigger_ticks_t trigger_after;
    logic [2:0] uplinks;
    policy_e policy;
    page_count_t high;
    page_count_t low;
  } cfg_set_t;

  // Dispatched record, slice table to uplink scheduler and lanes. For an event, slot is the
  // first covered slice, slot_count the number of consecutive covered slices, slice_id the
  // event ID, start the window start and ticks the window length. An early record is a
  // streaming slice dispatched before close. Its chain_mask then holds the chains already
  // final, and its dead_mask and flags are those known at dispatch.
  typedef struct packed {
    logic is_event;
    logic early;
    slot_t slot;
    slot_count_t slot_count;
    slice_id_t slice_id;
    epoch_t epoch;
    tick_time_t start;
    slice_ticks_t ticks;
    trigger_ticks_t trigger_before;
    mode_e mode;
    logic [2:0] uplinks;
    link_mask_t link_mask;
    link_mask_t chain_mask;
    link_mask_t dead_mask;
    rec_flags_t flags;
  } rec_t;

  // Chain made final, buffer manager to slice table and lanes, the cycle after its chain
  // descriptor write lands
  typedef struct packed {
    slot_t slot;
    link_t link;
  } chain_final_t;

  // Dispatch candidate, slice table to watermark tracker, for the close forecast. Older counts
  // the open slices ahead of it, and newest_end and next_mask describe the window's far side.
  typedef struct packed {
    slice_id_t slice_id;
    tick_time_t start;
    slice_ticks_t ticks;
    link_mask_t link_mask;
    depth_t older;
    logic window_full;
    tick_time_t newest_end;
    link_mask_t next_mask;
  } wm_candidate_t;

  // Close forecast in cycles, saturated. The largest emission time is 8,192 pages of 30 cycles,
  // well below the saturated value, so a saturated forecast never allows an early dispatch.
  localparam int unsigned ForecastW = 20;
  typedef logic [ForecastW-1:0] forecast_t;

  // Slice complete, slice table to lanes, for a record dispatched before close
  typedef struct packed {
    slot_t slot;
    link_mask_t chain_mask;
    link_mask_t dead_mask;
    rec_flags_t flags;
  } slice_done_t;

  // Lane completion, lane to slice table. Every covered slice loses one reader.
  typedef struct packed {
    logic is_event;
    slot_t slot;
    slot_count_t slot_count;
    link_mask_t poison_mask;
    rec_flags_t flags;
  } lane_done_t;

  // Slot lookup for event walks, lane to slice table and back a cycle later
  typedef struct packed {
    tick_time_t start;
    slice_ticks_t ticks;
    link_mask_t chain_mask;
    mode_e mode;
  } slot_view_t;

  // Slice lookup for the trigger matcher, slice table to matcher a cycle after the request
  typedef struct packed {
    logic opened;
    logic kept;
    logic complete;
    tick_time_t start;
    epoch_t epoch;
    cfg_set_t set;
    link_mask_t chain_mask;
    link_mask_t dead_mask;
    rec_flags_t flags;
  } trig_look_t;

  // Truncated-slice hit count for one link, lane to monitor
  typedef struct packed {
    link_t link;
    logic [ChainHitsW-1:0] hits;
  } trunc_count_t;

  // Run control, configuration to slice table
  typedef struct packed {
    slice_id_t  first_slice_id;
    tick_time_t start_time;
  } run_start_t;

  // Commit arm request and answer
  typedef struct packed {
    slice_id_t target;
    cfg_set_t  set;
  } arm_req_t;

  typedef enum logic [3:0] {
    REASON_NONE = 4'd0,
    REASON_RANGE = 4'd1,
    REASON_WINDOW_PAGES = 4'd2,
    REASON_LOW_HIGH = 4'd3,
    REASON_HEADROOM = 4'd4,
    REASON_SLOTS = 4'd5,
    REASON_TARGET_OPENED = 4'd6,
    REASON_ARMED = 4'd7,
    REASON_NOT_RUNNING = 4'd8,
    REASON_RETAINED_PAGES = 4'd9,
    REASON_MODE_UNAVAILABLE = 4'd10,
    REASON_TARGET_NEAR = 4'd11
  } reason_e;

  // Slice table status for registers
  typedef struct packed {
    logic running;
    logic drained;
    slice_id_t newest_slice_id;
    epoch_t opened_epoch;
    epoch_t emitted_epoch;
    depth_t open_count;
  } st_status_t;

  // Oldest open slice, slice table to watermark tracker
  typedef struct packed {
    slice_id_t slice_id;
    tick_time_t start;
    slice_ticks_t ticks;
    link_mask_t link_mask;
  } wm_slice_t;

  // Admission events, one cycle each, to the monitor
  typedef struct packed {
    logic overload_entered;
    logic hold_active;
    logic slice_truncated;
    logic forced_close;
  } adm_events_t;

  // Trigger events, one cycle each, to the monitor
  typedef struct packed {
    logic accepted;
    logic late;
    logic overflowed;
    logic ignored;
  } trig_events_t;

  // Register access, bridge to core
  typedef struct packed {
    logic write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
  } reg_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic error;
  } reg_rsp_t;

  // One-hot searches over up to 32 positions. A narrower vector is zero-extended, and synthesis
  // removes the positions that are constant zero.
  localparam int unsigned SearchW = 32;
  localparam int unsigned SearchIndexW = 5;
  typedef logic [SearchW-1:0] search_mask_t;
  typedef logic [SearchIndexW-1:0] search_index_t;

  // Keep the lowest set bit. The prefix OR below each position takes log2 levels, where the
  // adder form, mask & (~mask + 1), can be built as a carry ripple.
  function automatic search_mask_t lowest_onehot(input search_mask_t mask);
    search_mask_t below;
    below = mask << 1;
    for (int unsigned span = 1; span < SearchW; span = span * 2) begin
      below = below | (below << span);
    end
    return mask & ~below;
  endfunction

  // Encode a one-hot vector, zero when no bit is set
  function automatic search_index_t onehot_index(input search_mask_t onehot);
    search_index_t index;
    index = '0;
    for (int unsigned position = 0; position < SearchW; position++) begin
      if (onehot[position]) begin
        index = index | SearchIndexW'(position);
      end
    end
    return index;
  endfunction

  // Difference of two times in three 16-bit parts that run side by side. The upper two parts
  // are formed both plain and with the borrow of the part below, and the top bit of each part
  // is its own borrow out. Synthesis builds each part as a ripple, and one 48-bit ripple does
  // not fit the cycle.
  localparam int unsigned TimePartW = TimeW / 3;
  typedef logic [TimePartW:0] time_part_t;

  typedef struct packed {
    time_part_t high;
    time_part_t high_borrowed;
    time_part_t middle;
    time_part_t middle_borrowed;
    time_part_t low;
  } time_difference_t;

  function automatic time_difference_t split_time_difference(input tick_time_t minuend,
                                                             input tick_time_t subtrahend);
    time_difference_t difference;
    difference.low = {1'b0, minuend[TimePartW-1:0]} - {1'b0, subtrahend[TimePartW-1:0]};
    difference.middle = {1'b0, minuend[2*TimePartW-1:TimePartW]} -
        {1'b0, subtrahend[2*TimePartW-1:TimePartW]};
    difference.middle_borrowed = {1'b0, minuend[2*TimePartW-1:TimePartW]} +
        ~{1'b0, subtrahend[2*TimePartW-1:TimePartW]};
    difference.high = {1'b0, minuend[TimeW-1:2*TimePartW]} -
        {1'b0, subtrahend[TimeW-1:2*TimePartW]};
    difference.high_borrowed = {1'b0, minuend[TimeW-1:2*TimePartW]} +
        ~{1'b0, subtrahend[TimeW-1:2*TimePartW]};
    return difference;
  endfunction

  // Pick the upper parts by the borrows
  function automatic tick_time_t join_time_difference(input time_difference_t difference);
    logic middle_borrow;
    middle_borrow = difference.low[TimePartW] ? difference.middle_borrowed[TimePartW] :
        difference.middle[TimePartW];
    return {
      middle_borrow ? difference.high_borrowed[TimePartW-1:0] : difference.high[TimePartW-1:0],
      difference.low[TimePartW] ? difference.middle_borrowed[TimePartW-1:0] :
          difference.middle[TimePartW-1:0],
      difference.low[TimePartW-1:0]
    };
  endfunction

  // Compare two times in three parts side by side, for the same reason
  function automatic logic time_at_or_after(input tick_time_t value, input tick_time_t bound);
    logic high_after;
    logic high_equal;
    logic middle_after;
    logic middle_equal;
    logic low_at_or_after;
    high_after = value[TimeW-1-:TimePartW] > bound[TimeW-1-:TimePartW];
    high_equal = value[TimeW-1-:TimePartW] == bound[TimeW-1-:TimePartW];
    middle_after = value[2*TimePartW-1-:TimePartW] > bound[2*TimePartW-1-:TimePartW];
    middle_equal = value[2*TimePartW-1-:TimePartW] == bound[2*TimePartW-1-:TimePartW];
    low_at_or_after = value[TimePartW-1:0] >= bound[TimePartW-1:0];
    return high_after || (high_equal && (middle_after || (middle_equal && low_at_or_after)));
  endfunction

endpackage
