// Histogram, latency, ECC, event counters and interrupts

module bw_monitor_stats
  import bw_pkg::*;
  import bw_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register writes
    input logic mon_stats_hist_clear,
    input logic mon_stats_worst_clear,
    input logic mon_stats_irq_status_write,
    input logic mon_stats_irq_enable_write,
    input reg_data_t mon_stats_wdata,
    input logic [RegDataW/8-1:0] mon_stats_strb,

    // Event sources
    input logic [3:0] cfg_mon_irq_events,
    input rx_events_t [NumLinks-1:0] rx_mon_events,
    input occupancy_t bm_mon_occupancy,
    input ecc_event_t bm_mon_ecc,
    input logic st_mon_latency_valid,
    input reg_data_t st_mon_latency_ticks,
    input logic [NumLinks-1:0] links_stats_timeout,
    input adm_events_t adm_mon_events,
    input trig_events_t trig_mon_events,
    input logic tbase_mon_tick,

    // Statistics registers
    output reg_data_t [HistBins-1:0] stats_mon_hist_bins,
    output reg_data_t stats_mon_worst_latency,
    output reg_data_t stats_mon_ecc_corrected,
    output reg_data_t stats_mon_ecc_uncorrectable,
    output page_t stats_mon_ecc_last_page,
    output logic stats_mon_ecc_last_valid,
    output reg_data_t stats_mon_overload_entries,
    output reg_data_t stats_mon_hold_cycles,
    output reg_data_t stats_mon_slices_truncated,
    output reg_data_t stats_mon_forced_closes,
    output reg_data_t stats_mon_trig_accepted,
    output reg_data_t stats_mon_trig_late,
    output reg_data_t stats_mon_trig_overflowed,
    output reg_data_t stats_mon_trig_ignored,
    output logic [IrqW-1:0] stats_mon_irq_status,
    output reg_data_t stats_mon_irq_enable,

    // Interrupt, core domain
    output logic mon_irq
);

  localparam int unsigned HistBinW = $clog2(HistBins);
  localparam int unsigned HistLowW = 8;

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

  // Histogram, latency and ECC
  logic [HistBinW-1:0] occupancy_bin;
  logic [HistBins-1:0] bin_tick_s1;
  reg_data_t hist_q[HistBins];
  logic [HistBins-1:0] hist_carry_q;
  logic [RegDataW-1:HistLowW] hist_high_next[HistBins];
  logic latency_valid_s1;
  reg_data_t latency_s1;
  reg_data_t worst_latency_q;
  reg_data_t ecc_corrected_q;
  reg_data_t ecc_uncorrectable_q;
  logic ecc_corrected_carry_q;
  logic ecc_uncorrectable_carry_q;
  logic [RegDataW-1:HistLowW] ecc_corrected_high_next;
  logic [RegDataW-1:HistLowW] ecc_uncorrectable_high_next;
  page_t ecc_last_page_q;
  logic ecc_last_valid_q;

  // Admission and trigger counters
  adm_events_t adm_events_s1;
  trig_events_t trig_events_s1;
  logic [EventCounters-1:0] count_events;
  reg_data_t event_counts_q[EventCounters];

  // Interrupt state
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_status_q;
  reg_data_t irq_enable_q;
  logic [IrqW-1:0] irq_clear;
  logic rx_error_s1;
  logic rx_overflow_s1;
  page_count_t pages_lost_q;
  logic pages_lost_s1;
  logic irq_q;

  logic unused_inputs;

  assign unused_inputs = ^{cfg_mon_irq_events[3], bm_mon_occupancy.free};

  // Sample occupancy each tick, as the enable of its bin
  assign occupancy_bin = bm_mon_occupancy.used[PageCountW-1] ? HistBinW'(HistBins - 1) :
      bm_mon_occupancy.used[PageCountW-2-:HistBinW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_tick_s1 <= '0;
    end else begin
      bin_tick_s1 <= tbase_mon_tick ? HistBins'(1) << occupancy_bin : '0;
    end
  end

  // Add the pending carry of every bin. The sums load the upper bits and also give the bin's
  // value, so the register read mux never takes an adder behind its select.
  always_comb begin
    for (int bin = 0; bin < HistBins; bin++) begin
      hist_high_next[bin] = hist_q[bin][RegDataW-1:HistLowW] +
          (RegDataW - HistLowW)'(hist_carry_q[bin]);
    end
  end

  // Give every bin its own incrementer and enable flop, so no select or shared flag reaches a carry.
  // The carry out of the low bits is registered and added to the upper bits in the next cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bin = 0; bin < HistBins; bin++) begin
        hist_q[bin] <= '0;
      end
      hist_carry_q <= '0;
    end else if (mon_stats_hist_clear) begin
      for (int bin = 0; bin < HistBins; bin++) begin
        hist_q[bin] <= '0;
      end
      hist_carry_q <= '0;
    end else begin
      for (int bin = 0; bin < HistBins; bin++) begin
        hist_q[bin][RegDataW-1:HistLowW] <= hist_high_next[bin];
        {hist_carry_q[bin], hist_q[bin][HistLowW-1:0]} <= {1'b0, hist_q[bin][HistLowW-1:0]} +
            (HistLowW + 1)'(bin_tick_s1[bin]);
      end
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      worst_latency_q <= '0;
    end else if (mon_stats_worst_clear) begin
      worst_latency_q <= latency_valid_s1 ? latency_s1 : '0;
    end else if (latency_valid_s1 && latency_s1 > worst_latency_q) begin
      worst_latency_q <= latency_s1;
    end
  end

  // Count ECC events, with the carry out of the low bits pending as in the bins
  assign ecc_corrected_high_next = ecc_corrected_q[RegDataW-1:HistLowW] +
      (RegDataW - HistLowW)'(ecc_corrected_carry_q);
  assign ecc_uncorrectable_high_next = ecc_uncorrectable_q[RegDataW-1:HistLowW] +
      (RegDataW - HistLowW)'(ecc_uncorrectable_carry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corrected_q <= '0;
      ecc_uncorrectable_q <= '0;
      ecc_corrected_carry_q <= 1'b0;
      ecc_uncorrectable_carry_q <= 1'b0;
      ecc_last_page_q <= '0;
      ecc_last_valid_q <= 1'b0;
    end else begin
      ecc_corrected_q[RegDataW-1:HistLowW] <= ecc_corrected_high_next;
      {ecc_corrected_carry_q, ecc_corrected_q[HistLowW-1:0]} <=
          {1'b0, ecc_corrected_q[HistLowW-1:0]} + (HistLowW + 1)'(bm_mon_ecc.corrected);
      ecc_uncorrectable_q[RegDataW-1:HistLowW] <= ecc_uncorrectable_high_next;
      {ecc_uncorrectable_carry_q, ecc_uncorrectable_q[HistLowW-1:0]} <=
          {1'b0, ecc_uncorrectable_q[HistLowW-1:0]} + (HistLowW + 1)'(bm_mon_ecc.uncorrectable);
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
    irq_set[IrqLinkTimeoutBit] = |links_stats_timeout;
    irq_set[IrqOverloadBit] = adm_events_s1.overload_entered;
    irq_set[IrqTriggerDroppedBit] = trig_events_s1.late || trig_events_s1.overflowed;
  end

  // Clear status bits
  always_comb begin
    irq_clear = '0;
    if (mon_stats_irq_status_write) begin
      for (int bit_index = 0; bit_index < IrqW; bit_index++) begin
        irq_clear[bit_index] = mon_stats_wdata[bit_index] && mon_stats_strb[bit_index/8];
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
    end else if (mon_stats_irq_enable_write) begin
      for (int lane = 0; lane < RegDataW / 8; lane++) begin
        if (mon_stats_strb[lane]) begin
          irq_enable_q[lane*8+:8] <= mon_stats_wdata[lane*8+:8] & MaskIrq[lane*8+:8];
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

  always_comb begin
    for (int bin = 0; bin < HistBins; bin++) begin
      stats_mon_hist_bins[bin] = {hist_high_next[bin], hist_q[bin][HistLowW-1:0]};
    end
  end

  assign stats_mon_worst_latency = worst_latency_q;
  assign stats_mon_ecc_corrected = {ecc_corrected_high_next, ecc_corrected_q[HistLowW-1:0]};
  assign stats_mon_ecc_uncorrectable = {
    ecc_uncorrectable_high_next, ecc_uncorrectable_q[HistLowW-1:0]
  };
  assign stats_mon_ecc_last_page = ecc_last_page_q;
  assign stats_mon_ecc_last_valid = ecc_last_valid_q;
  assign stats_mon_overload_entries = event_counts_q[CountOverloadEntries];
  assign stats_mon_hold_cycles = event_counts_q[CountHoldCycles];
  assign stats_mon_slices_truncated = event_counts_q[CountSlicesTruncated];
  assign stats_mon_forced_closes = event_counts_q[CountForcedCloses];
  assign stats_mon_trig_accepted = event_counts_q[CountTrigAccepted];
  assign stats_mon_trig_late = event_counts_q[CountTrigLate];
  assign stats_mon_trig_overflowed = event_counts_q[CountTrigOverflowed];
  assign stats_mon_trig_ignored = event_counts_q[CountTrigIgnored];
  assign stats_mon_irq_status = irq_status_q;
  assign stats_mon_irq_enable = irq_enable_q;

endmodule
