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
  logic [11:0] req_addr;
  logic [31:0] req_wdata;
  logic [3:0] req_strb;
  logic req_write;
  logic req_acts;
  logic mapped;
  logic [31:0] read_data;
  logic rsp_valid_q;
  reg_rsp_t rsp_q;

  // Register strobes
  logic link_select_write;
  logic snapshot_take;
  logic hist_clear;
  logic worst_clear;
  logic irq_status_write;
  logic irq_enable_write;

  // Per-link counters and snapshot
  logic [LinkW-1:0] link_select;
  logic [NumLinks-1:0] link_timeout_s1;
  logic [31:0] snap_placed;
  logic [31:0] snap_stale;
  logic [31:0] snap_masked;
  logic [31:0] snap_truncated;
  logic [31:0] snap_prerun;
  logic [31:0] snap_timeouts;
  rx_counters_t snap_rx;

  // Statistics and interrupts
  logic [HistBins-1:0][31:0] hist_bins;
  logic [31:0] worst_latency;
  logic [31:0] ecc_corrected;
  logic [31:0] ecc_uncorrectable;
  page_t ecc_last_page;
  logic ecc_last_valid;
  logic [31:0] overload_entries;
  logic [31:0] hold_cycles;
  logic [31:0] slices_truncated;
  logic [31:0] forced_closes;
  logic [31:0] trig_accepted;
  logic [31:0] trig_late;
  logic [31:0] trig_overflowed;
  logic [31:0] trig_ignored;
  logic [IrqW-1:0] irq_status;
  logic [31:0] irq_enable;

  assign req_addr = cfg_mon_req.addr;
  assign req_wdata = cfg_mon_req.wdata;
  assign req_strb = cfg_mon_req.strb;
  assign req_write = cfg_mon_req_valid && cfg_mon_req.write;
  assign req_acts = req_write && (req_strb != 4'b0000);

  // Decode the writes
  assign link_select_write = req_write && req_addr == AddrLinkSelect && req_strb[0];
  assign snapshot_take = req_acts && (req_addr == AddrLinkSelect);
  assign hist_clear = req_acts && (req_addr == AddrHistClear);
  assign worst_clear = req_acts && (req_addr == AddrWorstLatency);
  assign irq_status_write = req_write && req_addr == AddrIrqStatus;
  assign irq_enable_write = req_write && req_addr == AddrIrqEnable;

  bw_monitor_links u_links (
      .clk(clk),
      .rst_n(local_rst_n),
      .link_select_write(link_select_write),
      .link_select_wdata(req_wdata[LinkW-1:0]),
      .snapshot_take(snapshot_take),
      .link_select(link_select),
      .rx_mon_counters(rx_mon_counters),
      .rtr_mon_valid(rtr_mon_valid),
      .rtr_mon_event(rtr_mon_event),
      .pa_mon_valid(pa_mon_valid),
      .pa_mon_event(pa_mon_event),
      .fmt_mon_trunc_valid(fmt_mon_trunc_valid),
      .fmt_mon_trunc(fmt_mon_trunc),
      .wm_mon_timeout(wm_mon_timeout),
      .link_timeout_s1(link_timeout_s1),
      .snap_placed(snap_placed),
      .snap_stale(snap_stale),
      .snap_masked(snap_masked),
      .snap_truncated(snap_truncated),
      .snap_prerun(snap_prerun),
      .snap_timeouts(snap_timeouts),
      .snap_rx(snap_rx)
  );

  bw_monitor_stats u_stats (
      .clk(clk),
      .rst_n(local_rst_n),
      .hist_clear(hist_clear),
      .worst_clear(worst_clear),
      .irq_status_write(irq_status_write),
      .irq_enable_write(irq_enable_write),
      .reg_wdata(req_wdata),
      .reg_strb(req_strb),
      .cfg_mon_irq_events(cfg_mon_irq_events),
      .rx_mon_events(rx_mon_events),
      .bm_mon_occupancy(bm_mon_occupancy),
      .bm_mon_ecc(bm_mon_ecc),
      .st_mon_latency_valid(st_mon_latency_valid),
      .st_mon_latency_ticks(st_mon_latency_ticks),
      .link_timeout_s1(link_timeout_s1),
      .adm_mon_events(adm_mon_events),
      .trig_mon_events(trig_mon_events),
      .tbase_mon_tick(tbase_mon_tick),
      .hist_bins(hist_bins),
      .worst_latency(worst_latency),
      .ecc_corrected(ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .ecc_last_page(ecc_last_page),
      .ecc_last_valid(ecc_last_valid),
      .overload_entries(overload_entries),
      .hold_cycles(hold_cycles),
      .slices_truncated(slices_truncated),
      .forced_closes(forced_closes),
      .trig_accepted(trig_accepted),
      .trig_late(trig_late),
      .trig_overflowed(trig_overflowed),
      .trig_ignored(trig_ignored),
      .irq_status(irq_status),
      .irq_enable(irq_enable),
      .mon_irq(mon_irq)
  );

  // Read the registers
  always_comb begin
    mapped = 1'b1;
    read_data = '0;
    case (req_addr)
      AddrLinkSelect: read_data = 32'(link_select);
      AddrSnapPlaced: read_data = snap_placed;
      AddrSnapStale: read_data = snap_stale;
      AddrSnapMasked: read_data = snap_masked;
      AddrSnapTruncated: read_data = snap_truncated;
      AddrSnapPrerun: read_data = snap_prerun;
      AddrSnapTimeouts: read_data = snap_timeouts;
      AddrSnapFrames: read_data = snap_rx.frames;
      AddrSnapHits: read_data = snap_rx.hits;
      AddrSnapCrcErrors: read_data = 32'(snap_rx.crc_errors);
      AddrSnapFramingErrors: read_data = 32'(snap_rx.framing_errors);
      AddrSnapLockLosses: read_data = 32'(snap_rx.lock_losses);
      AddrSnapTimestampErrors: read_data = 32'(snap_rx.timestamp_errors);
      AddrSnapOverflows: read_data = 32'(snap_rx.overflows);
      AddrSnapStatus: read_data = 32'(snap_rx.locked);
      AddrHistClear: read_data = '0;
      AddrWorstLatency: read_data = worst_latency;
      AddrEccCorrected: read_data = ecc_corrected;
      AddrEccUncorrectable: read_data = ecc_uncorrectable;
      AddrEccLastPage: begin
        read_data[PageW-1:0] = ecc_last_page;
        read_data[EccLastPageValidBit] = ecc_last_valid;
      end
      AddrIrqStatus: read_data = 32'(irq_status);
      AddrIrqEnable: read_data = irq_enable;
      AddrIrqPending: read_data = 32'(irq_status & irq_enable[IrqW-1:0]);
      AddrOverloadEntries: read_data = overload_entries;
      AddrHoldCycles: read_data = hold_cycles;
      AddrSlicesTruncated: read_data = slices_truncated;
      AddrForcedCloses: read_data = forced_closes;
      AddrTrigAccepted: read_data = trig_accepted;
      AddrTrigLate: read_data = trig_late;
      AddrTrigOverflowed: read_data = trig_overflowed;
      AddrTrigIgnored: read_data = trig_ignored;
      default: begin
        if (req_addr[11:6] == AddrHist[11:6] && req_addr[1:0] == 2'b00) begin
          read_data = hist_bins[req_addr[2+:HistBinW]];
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
