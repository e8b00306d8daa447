// Counters, histogram and interrupts

module bw_monitor
  import bw_pkg::*;
  import bw_reg_pkg::*;
(

    input logic clk,
    input logic rst_n,

    // Register access
    input logic cfg_mon_req_valid,
    input reg_req_t cfg_mon_req,
    output logic mon_cfg_rsp_valid,
    output reg_rsp_t mon_cfg_rsp,
    input logic [3:0] cfg_mon_irq_events,

    // Event sources
    input rx_counters_t [NumLinks-1:0] rx_mon_counters,
    input rx_events_t [NumLinks-1:0] rx_mon_events,
    input logic [1:0] rtr_mon_valid,
    input hit_event_t [1:0] rtr_mon_event,
    input logic [1:0] pa_mon_valid,
    input hit_event_t [1:0] pa_mon_event,
    input logic [NumUplinks-1:0] fmt_mon_trunc_valid,
    input trunc_count_t [NumUplinks-1:0] fmt_mon_trunc,
    input occupancy_t bm_mon_occupancy,
    input ecc_event_t bm_mon_ecc,
    input logic st_mon_latency_valid,
    input logic [31:0] st_mon_latency_ticks,
    input link_mask_t wm_mon_timeout,
    input adm_events_t adm_mon_events,
    input trig_events_t trig_mon_events,
    input logic tbase_mon_tick,

    // Interrupt, core domain
    output logic mon_irq
);

  localparam int unsigned EventIncW = 2;
  localparam int unsigned PairIncW = ChainHitsW + 1;
  localparam int unsigned TruncIncW = ChainHitsW + 3;
  localparam int unsigned AddLowW = 10;
  localparam int unsigned AddMidW = TruncIncW + 1 - AddLowW;
  localparam int unsigned AddHighW = 32 - (TruncIncW + 1);
  localparam int unsigned HistBinW = $clog2(HistBins);

  // Admission and trigger counters
  localparam int unsigned EventCounters = 8;
  localparam int unsigned CountOverloadEntries = 0;
  localparam int unsigned CountHoldCycles = 1;
  localparam int unsigned CountSlicesTruncated = 2;
  localparam int unsigned CountForcedCloses = 3;
  localparam int unsigned CountTrigAccepted = 4;
  localparam int unsigned CountTrigLate = 5;
  localparam int unsigned CountTrigOverflowed = 6;
  localparam int unsigned CountTrigIgnored = 7;

  if (NumUplinks != 4) begin : g_bad_lanes
    $error("bw_monitor: the truncation adder tree expects four lanes");
  end

  // Per-link counters
  typedef struct packed {
    logic [31:0] placed;
    logic [31:0] stale;
    logic [31:0] masked;
    logic [31:0] truncated;
    logic [31:0] prerun;
    logic [31:0] timeouts;
  } link_counters_t;

  // Per-link counters that step by small amounts
  typedef struct packed {
    logic [31:0] stale;
    logic [31:0] masked;
    logic [31:0] prerun;
    logic [31:0] timeouts;
  } link_counts_t;

  typedef struct packed {
    logic [EventIncW-1:0] placed;
    logic [1:0][PairIncW-1:0] discarded;
    logic [EventIncW-1:0] stale;
    logic [EventIncW-1:0] masked;
    logic [EventIncW:0] truncated;
    logic [EventIncW-1:0] prerun;
    logic timeout;
  } link_incs_t;

  // A counter that takes large deltas, as a partial sum, the carry still to be added above its
  // low bits, and its upper bits plus and minus one
  typedef struct packed {
    logic [31:0] count;
    logic carry;
    logic [AddHighW-1:0] high_up;
    logic [AddHighW-1:0] high_down;
  } split_sum_t;

  typedef struct packed {
    logic [EventIncW-1:0] stale;
    logic [EventIncW-1:0] masked;
    logic [EventIncW-1:0] prerun;
    logic timeout;
    logic [TruncIncW-1:0] truncated;
    logic [TruncIncW:0] placed_delta;
  } link_net_t;

  // Add a signed delta to a counter held as a partial sum and a carry out of its low bits. The
  // carry is registered and added to the middle bits in the next cycle. The upper bits only step
  // by one, so they keep their neighbours one up and one down in registers, and the late carry
  // out of the middle bits only selects.
  function automatic split_sum_t add_split(input split_sum_t sum, input logic [TruncIncW:0] delta);
    split_sum_t result;
    logic [AddLowW:0] low;
    logic [AddMidW:0] mid;
    logic [AddHighW-1:0] high;
    high = sum.count[31:TruncIncW+1];
    low = {1'b0, sum.count[AddLowW-1:0]} + {1'b0, delta[AddLowW-1:0]};
    mid = {1'b0, sum.count[TruncIncW:AddLowW]} + {1'b0, delta[TruncIncW:AddLowW]} +
        AddMidW'(sum.carry);
    result.carry = low[AddLowW];
    result.count[TruncIncW:0] = {mid[AddMidW-1:0], low[AddLowW-1:0]};
    unique case ({delta[TruncIncW], mid[AddMidW]})
      2'b10: begin
        result.count[31:TruncIncW+1] = sum.high_down;
        result.high_up = high;
        result.high_down = sum.high_down - 1'b1;
      end
      2'b01: begin
        result.count[31:TruncIncW+1] = sum.high_up;
        result.high_up = sum.high_up + 1'b1;
        result.high_down = high;
      end
      default: begin
        result.count[31:TruncIncW+1] = high;
        result.high_up = sum.high_up;
        result.high_down = sum.high_down;
      end
    endcase
    return result;
  endfunction

  // Give a counter's value from its partial sum and the carry still to be added
  function automatic logic [31:0] add_carry(input logic [31:0] count, input logic carry);
    return {count[31:AddLowW] + (32 - AddLowW)'(carry), count[AddLowW-1:0]};
  endfunction

  // Event capture, stage 1
  logic [1:0] rtr_valid_s1;
  hit_event_t [1:0] rtr_event_s1;
  logic [1:0] pa_valid_s1;
  hit_event_t [1:0] pa_event_s1;
  logic [NumUplinks-1:0] trunc_valid_s1;
  trunc_count_t [NumUplinks-1:0] trunc_s1;
  logic [NumLinks-1:0] timeout_s1;

  // Per-link increments, stages 2 and 3
  link_incs_t incs[NumLinks];
  logic [ChainHitsW-1:0] lane_hits[NumLinks][NumUplinks];
  link_incs_t incs_s2[NumLinks];
  link_net_t net[NumLinks];
  link_net_t net_s3[NumLinks];
  link_counts_t counters_q[NumLinks];
  split_sum_t placed_sum_q[NumLinks];
  split_sum_t truncated_sum_q[NumLinks];

  // Snapshot
  logic [LinkW-1:0] link_select_q;
  link_counters_t snap_counters_q;
  rx_counters_t snap_rx_q;
  logic [LinkW-1:0] snap_link;
  logic snap_take;

  // Histogram, latency and ECC
  logic tick_s1;
  logic [HistBinW-1:0] bin_s1;
  logic [31:0] hist_q[HistBins];
  logic hist_clear;
  logic latency_valid_s1;
  logic [31:0] latency_s1;
  logic [31:0] worst_latency_q;
  logic worst_clear;
  logic [31:0] ecc_corrected_q;
  logic [31:0] ecc_uncorrectable_q;
  page_t ecc_last_page_q;
  logic ecc_last_valid_q;

  // Admission and trigger counters
  adm_events_t adm_events_s1;
  trig_events_t trig_events_s1;
  logic [EventCounters-1:0] count_events;
  logic [31:0] event_counts_q[EventCounters];

  // Interrupts
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_status_q;
  logic [31:0] irq_enable_q;
  logic [IrqW-1:0] irq_clear;
  logic rx_error_s1;
  logic rx_overflow_s1;
  page_count_t pages_lost_q;
  logic pages_lost_s1;
  logic irq_q;

  // Register access
  logic [11:0] req_addr;
  logic [31:0] req_wdata;
  logic [3:0] req_strb;
  logic req_write;
  logic req_acts;
  logic mapped;
  logic [31:0] read_data;
  logic rsp_valid_q;
  reg_rsp_t rsp_q;

  logic unused_inputs;

  assign unused_inputs = ^{cfg_mon_irq_events[3], bm_mon_occupancy.free};

  assign req_addr = cfg_mon_req.addr;
  assign req_wdata = cfg_mon_req.wdata;
  assign req_strb = cfg_mon_req.strb;
  assign req_write = cfg_mon_req_valid && cfg_mon_req.write;
  assign req_acts = req_write && (req_strb != 4'b0000);

  // Register the events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtr_valid_s1 <= '0;
      pa_valid_s1 <= '0;
      trunc_valid_s1 <= '0;
      timeout_s1 <= '0;
    end else begin
      rtr_valid_s1 <= rtr_mon_valid;
      pa_valid_s1 <= pa_mon_valid;
      trunc_valid_s1 <= fmt_mon_trunc_valid;
      timeout_s1 <= wm_mon_timeout;
    end
  end

  always_ff @(posedge clk) begin
    rtr_event_s1 <= rtr_mon_event;
    pa_event_s1 <= pa_mon_event;
    trunc_s1 <= fmt_mon_trunc;
  end

  // Sort the events by link
  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      incs[link] = '0;
      incs[link].timeout = timeout_s1[link];
      for (int port = 0; port < 2; port++) begin
        if (rtr_valid_s1[port] && rtr_event_s1[port].link == LinkW'(link)) begin
          case (rtr_event_s1[port].outcome)
            DROP_STALE: incs[link].stale = incs[link].stale + 1'b1;
            DROP_MASKED: incs[link].masked = incs[link].masked + 1'b1;
            DROP_TRUNCATED: incs[link].truncated = incs[link].truncated + 1'b1;
            DROP_PRERUN: incs[link].prerun = incs[link].prerun + 1'b1;
            default: begin
            end
          endcase
        end
        if (pa_valid_s1[port] && pa_event_s1[port].link == LinkW'(link)) begin
          case (pa_event_s1[port].outcome)
            DROP_NONE: incs[link].placed = incs[link].placed + 1'b1;
            DROP_TRUNCATED: incs[link].truncated = incs[link].truncated + 1'b1;
            default: begin
            end
          endcase
        end
      end
      for (int lane = 0; lane < NumUplinks; lane++) begin
        lane_hits[link][lane] = '0;
        if (trunc_valid_s1[lane] && trunc_s1[lane].link == LinkW'(link)) begin
          lane_hits[link][lane] = trunc_s1[lane].hits;
        end
      end

      // Add the lane counts in pairs, and the pairs in the next stage
      incs[link].discarded[0] = PairIncW'(lane_hits[link][0]) + PairIncW'(lane_hits[link][1]);
      incs[link].discarded[1] = PairIncW'(lane_hits[link][2]) + PairIncW'(lane_hits[link][3]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int link = 0; link < NumLinks; link++) begin
        incs_s2[link] <= '0;
      end
    end else begin
      incs_s2 <= incs;
    end
  end

  // Net the placed and truncated counts in a stage of its own, so the counter stage stays a
  // two-input add. The other counts wait beside them, so a snapshot sees every count of a
  // cycle together.
  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      net[link].stale = incs_s2[link].stale;
      net[link].masked = incs_s2[link].masked;
      net[link].prerun = incs_s2[link].prerun;
      net[link].timeout = incs_s2[link].timeout;
      net[link].truncated = TruncIncW'(incs_s2[link].truncated) +
          TruncIncW'(incs_s2[link].discarded[0]) + TruncIncW'(incs_s2[link].discarded[1]);
      net[link].placed_delta = (TruncIncW + 1)'(incs_s2[link].placed) -
          (TruncIncW + 1)'(incs_s2[link].discarded[0]) -
          (TruncIncW + 1)'(incs_s2[link].discarded[1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int link = 0; link < NumLinks; link++) begin
        net_s3[link] <= '0;
      end
    end else begin
      net_s3 <= net;
    end
  end

  // Add the increments
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int link = 0; link < NumLinks; link++) begin
        counters_q[link] <= '0;
        placed_sum_q[link] <= '{count: '0, carry: 1'b0, high_up: AddHighW'(1), high_down: '1};
        truncated_sum_q[link] <= '{count: '0, carry: 1'b0, high_up: AddHighW'(1), high_down: '1};
      end
    end else begin
      for (int link = 0; link < NumLinks; link++) begin
        // Move hits of a truncated slice from placed to truncated, where they were counted first
        placed_sum_q[link] <= add_split(placed_sum_q[link], net_s3[link].placed_delta);
        counters_q[link].stale <= counters_q[link].stale + 32'(net_s3[link].stale);
        counters_q[link].masked <= counters_q[link].masked + 32'(net_s3[link].masked);
        truncated_sum_q[link] <= add_split(truncated_sum_q[link], {1'b0, net_s3[link].truncated});
        counters_q[link].prerun <= counters_q[link].prerun + 32'(net_s3[link].prerun);
        counters_q[link].timeouts <= counters_q[link].timeouts + 32'(net_s3[link].timeout);
      end
    end
  end

  // Take a snapshot of one link
  assign snap_take = req_acts && (req_addr == AddrLinkSelect);
  assign snap_link = req_strb[0] ? req_wdata[LinkW-1:0] : link_select_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_select_q <= '0;
    end else if (req_write && req_addr == AddrLinkSelect && req_strb[0]) begin
      link_select_q <= req_wdata[LinkW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_counters_q <= '0;
      snap_rx_q <= '0;
    end else if (snap_take) begin
      if (32'(snap_link) < NumLinks) begin
        snap_counters_q.placed <= add_carry(
            placed_sum_q[snap_link].count, placed_sum_q[snap_link].carry
        );
        snap_counters_q.stale <= counters_q[snap_link].stale;
        snap_counters_q.masked <= counters_q[snap_link].masked;
        snap_counters_q.truncated <= add_carry(
            truncated_sum_q[snap_link].count, truncated_sum_q[snap_link].carry
        );
        snap_counters_q.prerun <= counters_q[snap_link].prerun;
        snap_counters_q.timeouts <= counters_q[snap_link].timeouts;
        snap_rx_q <= rx_mon_counters[snap_link];
      end else begin
        snap_counters_q <= '0;
        snap_rx_q <= '0;
      end
    end
  end

  // Sample the occupancy once per tick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_s1 <= 1'b0;
      bin_s1  <= '0;
    end else begin
      tick_s1 <= tbase_mon_tick;
      bin_s1 <= bm_mon_occupancy.used[PageCountW-1] ? HistBinW'(HistBins - 1) :
          bm_mon_occupancy.used[PageCountW-2-:HistBinW];
    end
  end

  assign hist_clear = req_acts && (req_addr == AddrHistClear);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bin = 0; bin < HistBins; bin++) begin
        hist_q[bin] <= '0;
      end
    end else if (hist_clear) begin
      for (int bin = 0; bin < HistBins; bin++) begin
        hist_q[bin] <= '0;
      end
    end else if (tick_s1) begin
      hist_q[bin_s1] <= hist_q[bin_s1] + 1'b1;
    end
  end

  // Keep the worst latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latency_valid_s1 <= 1'b0;
      latency_s1 <= '0;
    end else begin
      latency_valid_s1 <= st_mon_latency_valid;
      if (st_mon_latency_valid) begin
        latency_s1 <= st_mon_latency_ticks;
      end
    end
  end

  assign worst_clear = req_acts && (req_addr == AddrWorstLatency);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      worst_latency_q <= '0;
    end else if (worst_clear) begin
      worst_latency_q <= latency_valid_s1 ? latency_s1 : '0;
    end else if (latency_valid_s1 && latency_s1 > worst_latency_q) begin
      worst_latency_q <= latency_s1;
    end
  end

  // Count ECC events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corrected_q <= '0;
      ecc_uncorrectable_q <= '0;
      ecc_last_page_q <= '0;
      ecc_last_valid_q <= 1'b0;
    end else begin
      if (bm_mon_ecc.corrected) begin
        ecc_corrected_q <= ecc_corrected_q + 1'b1;
      end
      if (bm_mon_ecc.uncorrectable) begin
        ecc_uncorrectable_q <= ecc_uncorrectable_q + 1'b1;
      end
      if (bm_mon_ecc.corrected || bm_mon_ecc.uncorrectable) begin
        ecc_last_page_q  <= bm_mon_ecc.page;
        ecc_last_valid_q <= 1'b1;
      end
    end
  end

  // Count admission and trigger events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_events_s1  <= '0;
      trig_events_s1 <= '0;
    end else begin
      adm_events_s1  <= adm_mon_events;
      trig_events_s1 <= trig_mon_events;
    end
  end

  always_comb begin
    count_events[CountOverloadEntries] = adm_events_s1.overload_entered;
    count_events[CountHoldCycles] = adm_events_s1.hold_active;
    count_events[CountSlicesTruncated] = adm_events_s1.slice_truncated;
    count_events[CountForcedCloses] = adm_events_s1.forced_close;
    count_events[CountTrigAccepted] = trig_events_s1.accepted;
    count_events[CountTrigLate] = trig_events_s1.late;
    count_events[CountTrigOverflowed] = trig_events_s1.overflowed;
    count_events[CountTrigIgnored] = trig_events_s1.ignored;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < EventCounters; index++) begin
        event_counts_q[index] <= '0;
      end
    end else begin
      for (int index = 0; index < EventCounters; index++) begin
        if (count_events[index]) begin
          event_counts_q[index] <= event_counts_q[index] + 1'b1;
        end
      end
    end
  end

  // Collect the interrupt causes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_error_s1 <= 1'b0;
      rx_overflow_s1 <= 1'b0;
      pages_lost_q <= '0;
      pages_lost_s1 <= 1'b0;
    end else begin
      rx_error_s1 <= 1'b0;
      rx_overflow_s1 <= 1'b0;
      for (int link = 0; link < NumLinks; link++) begin
        if (rx_mon_events[link].crc_error || rx_mon_events[link].framing_error ||
            rx_mon_events[link].lock_loss || rx_mon_events[link].timestamp_error) begin
          rx_error_s1 <= 1'b1;
        end
        if (rx_mon_events[link].overflow) begin
          rx_overflow_s1 <= 1'b1;
        end
      end
      pages_lost_q  <= bm_mon_occupancy.lost;
      pages_lost_s1 <= bm_mon_occupancy.lost > pages_lost_q;
    end
  end

  always_comb begin
    irq_set = '0;
    irq_set[IrqCommitAcceptedBit] = cfg_mon_irq_events[0];
    irq_set[IrqCommitRefusedBit] = cfg_mon_irq_events[1];
    irq_set[IrqRunDrainedBit] = cfg_mon_irq_events[2];
    irq_set[IrqEccCorrectedBit] = bm_mon_ecc.corrected;
    irq_set[IrqEccUncorrectableBit] = bm_mon_ecc.uncorrectable;
    irq_set[IrqRxErrorBit] = rx_error_s1;
    irq_set[IrqRxOverflowBit] = rx_overflow_s1;
    irq_set[IrqPagesLostBit] = pages_lost_s1;
    irq_set[IrqLinkTimeoutBit] = |timeout_s1;
    irq_set[IrqOverloadBit] = adm_events_s1.overload_entered;
    irq_set[IrqTriggerDroppedBit] = trig_events_s1.late || trig_events_s1.overflowed;
  end

  // Clear status bits written with one, under their byte strobes
  always_comb begin
    irq_clear = '0;
    if (req_write && req_addr == AddrIrqStatus) begin
      for (int bit_index = 0; bit_index < IrqW; bit_index++) begin
        irq_clear[bit_index] = req_wdata[bit_index] && req_strb[bit_index/8];
      end
    end
  end

  // A cause raised in the cycle of a clear stays set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (req_write && req_addr == AddrIrqEnable) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (req_strb[lane]) begin
          irq_enable_q[lane*8+:8] <= req_wdata[lane*8+:8] & MaskIrq[lane*8+:8];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q[IrqW-1:0]);
    end
  end

  assign mon_irq = irq_q;

  // Read the registers
  always_comb begin
    mapped = 1'b1;
    read_data = '0;
    case (req_addr)
      AddrLinkSelect: read_data = 32'(link_select_q);
      AddrSnapPlaced: read_data = snap_counters_q.placed;
      AddrSnapStale: read_data = snap_counters_q.stale;
      AddrSnapMasked: read_data = snap_counters_q.masked;
      AddrSnapTruncated: read_data = snap_counters_q.truncated;
      AddrSnapPrerun: read_data = snap_counters_q.prerun;
      AddrSnapTimeouts: read_data = snap_counters_q.timeouts;
      AddrSnapFrames: read_data = snap_rx_q.frames;
      AddrSnapHits: read_data = snap_rx_q.hits;
      AddrSnapCrcErrors: read_data = 32'(snap_rx_q.crc_errors);
      AddrSnapFramingErrors: read_data = 32'(snap_rx_q.framing_errors);
      AddrSnapLockLosses: read_data = 32'(snap_rx_q.lock_losses);
      AddrSnapTimestampErrors: read_data = 32'(snap_rx_q.timestamp_errors);
      AddrSnapOverflows: read_data = 32'(snap_rx_q.overflows);
      AddrSnapStatus: read_data = 32'(snap_rx_q.locked);
      AddrHistClear: read_data = '0;
      AddrWorstLatency: read_data = worst_latency_q;
      AddrEccCorrected: read_data = ecc_corrected_q;
      AddrEccUncorrectable: read_data = ecc_uncorrectable_q;
      AddrEccLastPage: begin
        read_data[PageW-1:0] = ecc_last_page_q;
        read_data[EccLastPageValidBit] = ecc_last_valid_q;
      end
      AddrIrqStatus: read_data = 32'(irq_status_q);
      AddrIrqEnable: read_data = irq_enable_q;
      AddrIrqPending: read_data = 32'(irq_status_q & irq_enable_q[IrqW-1:0]);
      AddrOverloadEntries: read_data = event_counts_q[CountOverloadEntries];
      AddrHoldCycles: read_data = event_counts_q[CountHoldCycles];
      AddrSlicesTruncated: read_data = event_counts_q[CountSlicesTruncated];
      AddrForcedCloses: read_data = event_counts_q[CountForcedCloses];
      AddrTrigAccepted: read_data = event_counts_q[CountTrigAccepted];
      AddrTrigLate: read_data = event_counts_q[CountTrigLate];
      AddrTrigOverflowed: read_data = event_counts_q[CountTrigOverflowed];
      AddrTrigIgnored: read_data = event_counts_q[CountTrigIgnored];
      default: begin
        if (req_addr[11:6] == AddrHist[11:6] && req_addr[1:0] == 2'b00) begin
          read_data = hist_q[req_addr[2+:HistBinW]];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Answer exactly one cycle after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= cfg_mon_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_mon_req_valid) begin
      rsp_q.error <= !mapped;
      rsp_q.rdata <= (!mapped || cfg_mon_req.write) ? '0 : read_data;
    end
  end

  assign mon_cfg_rsp_valid = rsp_valid_q;
  assign mon_cfg_rsp = rsp_q;

endmodule
