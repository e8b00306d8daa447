// Link counter checker

module bw_monitor_links_sva
  import bw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic mon_links_select_write,
    input logic [LinkW-1:0] mon_links_select_wdata,
    input logic mon_links_snapshot_take,
    input logic [LinkW-1:0] links_mon_select,
    input logic [1:0] rtr_mon_valid,
    input hit_event_t [1:0] rtr_mon_event,
    input logic [1:0] pa_mon_valid,
    input hit_event_t [1:0] pa_mon_event,
    input logic [NumUplinks-1:0] fmt_mon_trunc_valid,
    input trunc_count_t [NumUplinks-1:0] fmt_mon_trunc,
    input link_mask_t wm_mon_timeout,
    input logic [31:0] links_mon_snap_placed,
    input logic [31:0] links_mon_snap_stale,
    input logic [31:0] links_mon_snap_masked,
    input logic [31:0] links_mon_snap_truncated,
    input logic [31:0] links_mon_snap_prerun,
    input logic [31:0] links_mon_snap_timeouts
);

  // Cycles from the event ports to the counter stage
  localparam int unsigned EventStages = 3;

  typedef struct packed {
    logic [1:0] rtr_valid;
    hit_event_t [1:0] rtr_event;
    logic [1:0] pa_valid;
    hit_event_t [1:0] pa_event;
    logic [NumUplinks-1:0] trunc_valid;
    trunc_count_t [NumUplinks-1:0] trunc;
    link_mask_t timeout;
  } events_t;

  typedef struct packed {
    logic [31:0] stale;
    logic [31:0] masked;
    logic [31:0] prerun;
    logic [31:0] timeouts;
  } small_counts_t;

  events_t events_q[EventStages];
  events_t counted;
  logic [31:0] placed_q[NumLinks];
  logic [31:0] truncated_q[NumLinks];
  small_counts_t small_q[NumLinks];
  small_counts_t snap_small;
  logic [LinkW-1:0] snap_link;
  logic snap_in_range;
  logic [31:0] snap_placed;
  logic [31:0] snap_truncated;

  // Delay the events as far as the counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < EventStages; stage++) begin
        events_q[stage] <= '0;
      end
    end else begin
      events_q[0] <= '{
          rtr_valid: rtr_mon_valid,
          rtr_event: rtr_mon_event,
          pa_valid: pa_mon_valid,
          pa_event: pa_mon_event,
          trunc_valid: fmt_mon_trunc_valid,
          trunc: fmt_mon_trunc,
          timeout: wm_mon_timeout
      };
      for (int stage = 1; stage < EventStages; stage++) begin
        events_q[stage] <= events_q[stage-1];
      end
    end
  end

  assign counted = events_q[EventStages-1];

  // Count placed and truncated hits of every link in full 32-bit sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int link = 0; link < NumLinks; link++) begin
        placed_q[link] <= '0;
        truncated_q[link] <= '0;
      end
    end else begin
      for (int link = 0; link < NumLinks; link++) begin
        logic [31:0] placed;
        logic [31:0] truncated;
        placed = placed_q[link];
        truncated = truncated_q[link];
        for (int port = 0; port < 2; port++) begin
          if (counted.rtr_valid[port] && counted.rtr_event[port].link == LinkW'(link) &&
              counted.rtr_event[port].outcome == DROP_TRUNCATED) begin
            truncated = truncated + 1;
          end
          if (counted.pa_valid[port] && counted.pa_event[port].link == LinkW'(link)) begin
            if (counted.pa_event[port].outcome == DROP_NONE) begin
              placed = placed + 1;
            end else if (counted.pa_event[port].outcome == DROP_TRUNCATED) begin
              truncated = truncated + 1;
            end
          end
        end
        for (int lane = 0; lane < NumUplinks; lane++) begin
          if (counted.trunc_valid[lane] && counted.trunc[lane].link == LinkW'(link)) begin
            placed = placed - 32'(counted.trunc[lane].hits);
            truncated = truncated + 32'(counted.trunc[lane].hits);
          end
        end
        placed_q[link] <= placed;
        truncated_q[link] <= truncated;
      end
    end
  end

  // Count the small outcomes and the timeouts of every link in full 32-bit sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int link = 0; link < NumLinks; link++) begin
        small_q[link] <= '0;
      end
    end else begin
      for (int link = 0; link < NumLinks; link++) begin
        small_counts_t counts;
        counts = small_q[link];
        for (int port = 0; port < 2; port++) begin
          if (counted.rtr_valid[port] && counted.rtr_event[port].link == LinkW'(link)) begin
            case (counted.rtr_event[port].outcome)
              DROP_STALE: counts.stale = counts.stale + 1;
              DROP_MASKED: counts.masked = counts.masked + 1;
              DROP_PRERUN: counts.prerun = counts.prerun + 1;
              default: begin
              end
            endcase
          end
        end
        counts.timeouts = counts.timeouts + 32'(counted.timeout[link]);
        small_q[link] <= counts;
      end
    end
  end

  // Pick the link that a snapshot reads
  assign snap_link = mon_links_select_write ? mon_links_select_wdata : links_mon_select;
  assign snap_in_range = 32'(snap_link) < NumLinks;
  assign snap_placed = snap_in_range ? placed_q[snap_link] : '0;
  assign snap_truncated = snap_in_range ? truncated_q[snap_link] : '0;
  assign snap_small = snap_in_range ? small_q[snap_link] : '0;

  // A snapshot gives the full sums of its cycle
  a_snap_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_links_snapshot_take |=> links_mon_snap_placed == $past(snap_placed))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_snap_truncated :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_links_snapshot_take |=> links_mon_snap_truncated == $past(snap_truncated))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_snap_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_links_snapshot_take |=> links_mon_snap_stale == $past(snap_small.stale))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_snap_masked :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_links_snapshot_take |=> links_mon_snap_masked == $past(snap_small.masked))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_snap_prerun :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_links_snapshot_take |=> links_mon_snap_prerun == $past(snap_small.prerun))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_snap_timeouts :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_links_snapshot_take |=> links_mon_snap_timeouts == $past(snap_small.timeouts))
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_monitor_links bw_monitor_links_sva u_monitor_links_sva (
    .clk(clk),
    .rst_n(rst_n),
    .mon_links_select_write(mon_links_select_write),
    .mon_links_select_wdata(mon_links_select_wdata),
    .mon_links_snapshot_take(mon_links_snapshot_take),
    .links_mon_select(links_mon_select),
    .rtr_mon_valid(rtr_mon_valid),
    .rtr_mon_event(rtr_mon_event),
    .pa_mon_valid(pa_mon_valid),
    .pa_mon_event(pa_mon_event),
    .fmt_mon_trunc_valid(fmt_mon_trunc_valid),
    .fmt_mon_trunc(fmt_mon_trunc),
    .wm_mon_timeout(wm_mon_timeout),
    .links_mon_snap_placed(links_mon_snap_placed),
    .links_mon_snap_stale(links_mon_snap_stale),
    .links_mon_snap_masked(links_mon_snap_masked),
    .links_mon_snap_truncated(links_mon_snap_truncated),
    .links_mon_snap_prerun(links_mon_snap_prerun),
    .links_mon_snap_timeouts(links_mon_snap_timeouts)
);
