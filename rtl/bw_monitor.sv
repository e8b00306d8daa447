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

  logic local_rst_n;

  // Register the core reset inside the unit
  bw_reset_stage u_reset_stage (
      .clk(clk),
      .rst_n(rst_n),
      .rst_stage_n(local_rst_n)
  );

  localparam int unsigned HistBinW = $clog2(HistBins);

  // Register access
  reg_addr_t req_addr;
  reg_data_t req_wdata;
  logic [RegDataW/8-1:0] req_strb;
  logic req_write;
  logic req_acts;
  logic mapped;
  reg_data_t read_data;
  logic rsp_valid_q;
  reg_rsp_t rsp_q;

  // Register strobes
  logic mon_links_select_write;
  logic mon_links_snapshot_take;
  logic mon_stats_hist_clear;
  logic mon_stats_worst_clear;
  logic mon_stats_irq_status_write;
  logic mon_stats_irq_enable_write;

  // Per-link counters and snapshot
  logic [LinkW-1:0] links_mon_select;
  logic [NumLinks-1:0] links_stats_timeout;
  reg_data_t links_mon_snap_placed;
  reg_data_t links_mon_snap_stale;
  reg_data_t links_mon_snap_masked;
  reg_data_t links_mon_snap_truncated;
  reg_data_t links_mon_snap_prerun;
  reg_data_t links_mon_snap_timeouts;
  rx_counters_t links_mon_snap_rx;

  // Statistics and interrupts
  reg_data_t [HistBins-1:0] stats_mon_hist_bins;
  reg_data_t stats_mon_worst_latency;
  reg_data_t stats_mon_ecc_corrected;
  reg_data_t stats_mon_ecc_uncorrectable;
  page_t stats_mon_ecc_last_page;
  logic stats_mon_ecc_last_valid;
  reg_data_t stats_mon_overload_entries;
  reg_data_t stats_mon_hold_cycles;
  reg_data_t stats_mon_slices_truncated;
  reg_data_t stats_mon_forced_closes;
  reg_data_t stats_mon_trig_accepted;
  reg_data_t stats_mon_trig_late;
  reg_data_t stats_mon_trig_overflowed;
  reg_data_t stats_mon_trig_ignored;
  logic [IrqW-1:0] stats_mon_irq_status;
  reg_data_t stats_mon_irq_enable;

  assign req_addr = cfg_mon_req.addr;
  assign req_wdata = cfg_mon_req.wdata;
  assign req_strb = cfg_mon_req.strb;
  assign req_write = cfg_mon_req_valid && cfg_mon_req.write;
  assign req_acts = req_write && (req_strb != '0);

  // Decode the writes
  assign mon_links_select_write = req_write && req_addr == AddrLinkSelect && req_strb[0];
  assign mon_links_snapshot_take = req_acts && (req_addr == AddrLinkSelect);
  assign mon_stats_hist_clear = req_acts && (req_addr == AddrHistClear);
  assign mon_stats_worst_clear = req_acts && (req_addr == AddrWorstLatency);
  assign mon_stats_irq_status_write = req_write && req_addr == AddrIrqStatus;
  assign mon_stats_irq_enable_write = req_write && req_addr == AddrIrqEnable;

  bw_monitor_links u_links (
      .clk(clk),
      .rst_n(local_rst_n),
      .mon_links_select_write(mon_links_select_write),
      .mon_links_select_strobe(req_strb[0]),
      .mon_links_select_wdata(req_wdata[LinkW-1:0]),
      .mon_links_snapshot_take(mon_links_snapshot_take),
      .links_mon_select(links_mon_select),
      .rx_mon_counters(rx_mon_counters),
      .rtr_mon_valid(rtr_mon_valid),
      .rtr_mon_event(rtr_mon_event),
      .pa_mon_valid(pa_mon_valid),
      .pa_mon_event(pa_mon_event),
      .fmt_mon_trunc_valid(fmt_mon_trunc_valid),
      .fmt_mon_trunc(fmt_mon_trunc),
      .wm_mon_timeout(wm_mon_timeout),
      .links_stats_timeout(links_stats_timeout),
      .links_mon_snap_placed(links_mon_snap_placed),
      .links_mon_snap_stale(links_mon_snap_stale),
      .links_mon_snap_masked(links_mon_snap_masked),
      .links_mon_snap_truncated(links_mon_snap_truncated),
      .links_mon_snap_prerun(links_mon_snap_prerun),
      .links_mon_snap_timeouts(links_mon_snap_timeouts),
      .links_mon_snap_rx(links_mon_snap_rx)
  );

  bw_monitor_stats u_stats (
      .clk(clk),
      .rst_n(local_rst_n),
      .mon_stats_hist_clear(mon_stats_hist_clear),
      .mon_stats_worst_clear(mon_stats_worst_clear),
      .mon_stats_irq_status_write(mon_stats_irq_status_write),
      .mon_stats_irq_enable_write(mon_stats_irq_enable_write),
      .mon_stats_wdata(req_wdata),
      .mon_stats_strb(req_strb),
      .cfg_mon_irq_events(cfg_mon_irq_events),
      .rx_mon_events(rx_mon_events),
      .bm_mon_occupancy(bm_mon_occupancy),
      .bm_mon_ecc(bm_mon_ecc),
      .st_mon_latency_valid(st_mon_latency_valid),
      .st_mon_latency_ticks(st_mon_latency_ticks),
      .links_stats_timeout(links_stats_timeout),
      .adm_mon_events(adm_mon_events),
      .trig_mon_events(trig_mon_events),
      .tbase_mon_tick(tbase_mon_tick),
      .stats_mon_hist_bins(stats_mon_hist_bins),
      .stats_mon_worst_latency(stats_mon_worst_latency),
      .stats_mon_ecc_corrected(stats_mon_ecc_corrected),
      .stats_mon_ecc_uncorrectable(stats_mon_ecc_uncorrectable),
      .stats_mon_ecc_last_page(stats_mon_ecc_last_page),
      .stats_mon_ecc_last_valid(stats_mon_ecc_last_valid),
      .stats_mon_overload_entries(stats_mon_overload_entries),
      .stats_mon_hold_cycles(stats_mon_hold_cycles),
      .stats_mon_slices_truncated(stats_mon_slices_truncated),
      .stats_mon_forced_closes(stats_mon_forced_closes),
      .stats_mon_trig_accepted(stats_mon_trig_accepted),
      .stats_mon_trig_late(stats_mon_trig_late),
      .stats_mon_trig_overflowed(stats_mon_trig_overflowed),
      .stats_mon_trig_ignored(stats_mon_trig_ignored),
      .stats_mon_irq_status(stats_mon_irq_status),
      .stats_mon_irq_enable(stats_mon_irq_enable),
      .mon_irq(mon_irq)
  );

  // Read the registers
  always_comb begin
    mapped = 1'b1;
    read_data = '0;
    case (req_addr)
      AddrLinkSelect: read_data = 32'(links_mon_select);
      AddrSnapPlaced: read_data = links_mon_snap_placed;
      AddrSnapStale: read_data = links_mon_snap_stale;
      AddrSnapMasked: read_data = links_mon_snap_masked;
      AddrSnapTruncated: read_data = links_mon_snap_truncated;
      AddrSnapPrerun: read_data = links_mon_snap_prerun;
      AddrSnapTimeouts: read_data = links_mon_snap_timeouts;
      AddrSnapFrames: read_data = links_mon_snap_rx.frames;
      AddrSnapHits: read_data = links_mon_snap_rx.hits;
      AddrSnapCrcErrors: read_data = 32'(links_mon_snap_rx.crc_errors);
      AddrSnapFramingErrors: read_data = 32'(links_mon_snap_rx.framing_errors);
      AddrSnapLockLosses: read_data = 32'(links_mon_snap_rx.lock_losses);
      AddrSnapTimestampErrors: read_data = 32'(links_mon_snap_rx.timestamp_errors);
      AddrSnapOverflows: read_data = 32'(links_mon_snap_rx.overflows);
      AddrSnapStatus: read_data = 32'(links_mon_snap_rx.locked);
      AddrHistClear: read_data = '0;
      AddrWorstLatency: read_data = stats_mon_worst_latency;
      AddrEccCorrected: read_data = stats_mon_ecc_corrected;
      AddrEccUncorrectable: read_data = stats_mon_ecc_uncorrectable;
      AddrEccLastPage: begin
        read_data[PageW-1:0] = stats_mon_ecc_last_page;
        read_data[EccLastPageValidBit] = stats_mon_ecc_last_valid;
      end
      AddrIrqStatus: read_data = 32'(stats_mon_irq_status);
      AddrIrqEnable: read_data = stats_mon_irq_enable;
      AddrIrqPending: read_data = 32'(stats_mon_irq_status & stats_mon_irq_enable[IrqW-1:0]);
      AddrOverloadEntries: read_data = stats_mon_overload_entries;
      AddrHoldCycles: read_data = stats_mon_hold_cycles;
      AddrSlicesTruncated: read_data = stats_mon_slices_truncated;
      AddrForcedCloses: read_data = stats_mon_forced_closes;
      AddrTrigAccepted: read_data = stats_mon_trig_accepted;
      AddrTrigLate: read_data = stats_mon_trig_late;
      AddrTrigOverflowed: read_data = stats_mon_trig_overflowed;
      AddrTrigIgnored: read_data = stats_mon_trig_ignored;
      default: begin
        if (req_addr[11:6] == AddrHist[11:6] && req_addr[1:0] == 2'b00) begin
          read_data = stats_mon_hist_bins[req_addr[2+:HistBinW]];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Answer one cycle later
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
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
