// Watermark tracker checker

module bw_watermark_sva
  import bw_pkg::*;
#(
    parameter int unsigned BaseCopies = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0] rtr_wm_valid,
    input link_time_t [1:0] rtr_wm_time,
    input link_mask_t rtr_wm_pending,
    input logic st_wm_run_start,
    input logic st_wm_running,
    input logic wm_st_close_valid,
    input slice_id_t wm_st_close_id,
    input link_mask_t wm_cfg_dead_mask,
    input link_mask_t wm_adm_passed,
    input logic [NumLinks-1:0] wm_mon_timeout,
    input logic [NumLinks-1:0] rx_wm_activity,
    input logic [NumLinks-1:0] rx_wm_capture,
    input age_t [NumLinks-1:0] rx_wm_age,
    input logic [31:0] cfg_wm_link_timeout,
    input logic st_wm_oldest_valid,
    input wm_slice_t st_wm_oldest,
    input logic wm_st_forecast_valid,
    input slice_id_t wm_st_forecast_id,
    input forecast_t wm_st_forecast,

    // Internal state
    input logic oldest_valid_q,
    input wm_slice_t oldest_q,
    input tick_time_t [BaseCopies-1:0] base_q,
    input logic oldest_closed,
    input link_mask_t [1:0] lane_hit_q,
    input tick_time_t [NumLinks-1:0] link_time,
    input logic [NumLinks-1:0] link_seen,
    input logic cand_valid_q,
    input wm_candidate_t cand_q
);

  localparam int unsigned ResultDelay = 4;
  localparam int unsigned CloseBound = 8;
  localparam int unsigned ForecastDelay = 7;

  // Router lanes carry different links
  a_lanes_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   &rtr_wm_valid |-> rtr_wm_time[0].link != rtr_wm_time[1].link)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Every base copy holds the oldest start
  a_base_copies :
  assert property (@(posedge clk) disable iff (!rst_n) base_q == {BaseCopies{oldest_q.start}})
  else bw_sva_pkg::fail($sformatf("%m"));

  // A result belongs to the oldest slice the pipeline started from
  a_result_tag :
  assert property (@(posedge clk) disable iff (!rst_n) wm_st_close_valid |-> $past(
      oldest_valid_q, ResultDelay
  ) && $past(
      oldest_q.slice_id, ResultDelay
  ) == wm_st_close_id)
  else bw_sva_pkg::fail($sformatf("%m"));

  // A forecast belongs to the candidate its pipeline started from, with the base of that cycle
  a_forecast_tag :
  assert property (@(posedge clk) disable iff (!rst_n) wm_st_forecast_valid |-> $past(
      cand_valid_q, ForecastDelay
  ) && $past(
      oldest_valid_q, ForecastDelay
  ) && $past(
      cand_q.slice_id, ForecastDelay
  ) == wm_st_forecast_id)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_forecast_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      wm_st_forecast_valid
  ) && (wm_st_forecast_valid -> !$isunknown(
      {wm_st_forecast_id, wm_st_forecast}
  )))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {wm_st_close_valid, wm_cfg_dead_mask, wm_adm_passed, wm_mon_timeout}
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_passed_needs_slice :
  assert property (@(posedge clk) disable iff (!rst_n) wm_adm_passed != '0 |-> $past(
      oldest_valid_q, 2
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    // A link dies only by a timeout pulse while running
    a_dead_by_timeout :
    assert property (@(posedge clk) disable iff (!rst_n) wm_cfg_dead_mask[link] && !$past(
        wm_cfg_dead_mask[link]
    ) |-> wm_mon_timeout[link] && $past(
        st_wm_running
    ))
    else bw_sva_pkg::fail($sformatf("%m"));

    a_timeout_once :
    assert property (@(posedge clk) disable iff (!rst_n)
                     wm_mon_timeout[link] |-> wm_cfg_dead_mask[link] &&
                     !$past(
        wm_cfg_dead_mask[link]
    ))
    else bw_sva_pkg::fail($sformatf("%m"));

    // Readmission only when the oldest slice closes, or at a new run
    a_readmit_at_close :
    assert property (@(posedge clk) disable iff (!rst_n) !wm_cfg_dead_mask[link] && $past(
        wm_cfg_dead_mask[link]
    ) |-> $past(
        oldest_closed || st_wm_run_start
    ))
    else bw_sva_pkg::fail($sformatf("%m"));

    // The time of a link never moves backwards within a run
    a_time_forward :
    assert property (@(posedge clk) disable iff (!rst_n) link_seen[link] && $past(
        link_seen[link]
    ) |-> link_time[link] >= $past(
        link_time[link]
    ))
    else bw_sva_pkg::fail($sformatf("%m"));
  end

  // Latest time, age, silence, pending-clear count and liveness of every link, kept from the ports
  tick_time_t [NumLinks-1:0] latest_q;
  link_mask_t latest_seen_q;
  logic start_q;
  age_t age_q[NumLinks];
  logic [31:0] silence_q[NumLinks];
  logic [31:0] pending_clear_q[NumLinks];
  link_mask_t expired;
  link_mask_t overdue_q;
  link_mask_t dead_q;
  link_mask_t resumed_q;
  logic oldest_moved;
  link_mask_t link_done;
  link_mask_t link_live;
  logic closable;
  logic [7:0] waited_q;

  assign oldest_moved = oldest_valid_q &&
      (!st_wm_oldest_valid || st_wm_oldest.slice_id != oldest_q.slice_id);

  // A link whose age has reached the timeout, whose silence has reached the limit and that has
  // had no item waiting for the router's grant for PendingClearCycles cycles
  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      expired[link] = age_q[link] >= cfg_wm_link_timeout && silence_q[link] >= SilenceLimit &&
          pending_clear_q[link] >= PendingClearCycles;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latest_q <= '0;
      latest_seen_q <= '0;
      dead_q <= '0;
      resumed_q <= '0;
      start_q <= 1'b0;
      for (int link = 0; link < NumLinks; link++) begin
        age_q[link] <= '0;
        silence_q[link] <= '0;
        pending_clear_q[link] <= '0;
      end
    end else begin
      start_q <= st_wm_run_start;
      for (int link = 0; link < NumLinks; link++) begin
        link_mask_t timed_out;
        timed_out = '0;
        timed_out[link] = st_wm_running && !dead_q[link] && expired[link];

        if (st_wm_run_start || start_q) age_q[link] <= '0;
        else if (rx_wm_capture[link]) age_q[link] <= rx_wm_age[link];
        else if (age_q[link] != '1) age_q[link] <= age_q[link] + 1'b1;

        if (st_wm_run_start || start_q || rx_wm_activity[link]) silence_q[link] <= '0;
        else if (silence_q[link] != '1) silence_q[link] <= silence_q[link] + 1'b1;

        if (st_wm_run_start || start_q || rtr_wm_pending[link]) pending_clear_q[link] <= '0;
        else if (pending_clear_q[link] != '1) begin
          pending_clear_q[link] <= pending_clear_q[link] + 1'b1;
        end

        if (st_wm_run_start) begin
          latest_seen_q[link] <= 1'b0;
          dead_q[link] <= 1'b0;
          resumed_q[link] <= 1'b0;
        end else begin
          for (int lane = 0; lane < 2; lane++) begin
            if (rtr_wm_valid[lane] && rtr_wm_time[lane].link == LinkW'(link) &&
                (!latest_seen_q[link] || rtr_wm_time[lane].tick_time >= latest_q[link])) begin
              latest_seen_q[link] <= 1'b1;
              latest_q[link] <= rtr_wm_time[lane].tick_time;
            end
          end
          if (oldest_moved && (dead_q[link] || timed_out[link]) && resumed_q[link]) begin
            dead_q[link] <= 1'b0;
            resumed_q[link] <= 1'b0;
          end else begin
            dead_q[link] <= dead_q[link] || timed_out[link];
            resumed_q[link] <= (dead_q[link] || timed_out[link]) &&
                (resumed_q[link] || rx_wm_activity[link]);
          end
        end
      end
    end
  end

  // Each registered lane names at most one link
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    a_lane_one_link :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_hit_q[lane]))
    else bw_sva_pkg::fail($sformatf("%m"));
  end

  // The held time and the registered lanes give the latest time in the cycle after the router
  // sends it
  for (genvar link = 0; link < NumLinks; link++) begin : g_latest
    a_latest_time :
    assert property (@(posedge clk) disable iff (!rst_n)
                     link_seen[link] == latest_seen_q[link] &&
                     (!latest_seen_q[link] || link_time[link] == latest_q[link]))
    else bw_sva_pkg::fail($sformatf("%m"));
  end

  // Every link of the oldest slice has passed its end or timed out, and one is still live
  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      logic passed;
      passed = latest_seen_q[link] && latest_q[link] >= st_wm_oldest.start &&
          latest_q[link] - st_wm_oldest.start >= tick_time_t'(st_wm_oldest.ticks);
      link_done[link] = !st_wm_oldest.link_mask[link] || passed || expired[link];
      link_live[link] = st_wm_oldest.link_mask[link] && !dead_q[link] && !expired[link];
    end
  end

  assign closable = st_wm_running && st_wm_oldest_valid && (&link_done) && (link_live != '0);

  // Count the cycles the oldest slice waits for its close report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_q <= '0;
    end else if (!closable || oldest_moved || st_wm_run_start ||
                 (wm_st_close_valid && wm_st_close_id == st_wm_oldest.slice_id)) begin
      waited_q <= '0;
    end else if (waited_q != '1) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  // Count the cycles a running link stays live after it has expired
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overdue_q <= '0;
    end else begin
      overdue_q <= (st_wm_running && !st_wm_run_start) ? (expired & ~wm_cfg_dead_mask) : '0;
    end
  end

  for (genvar link = 0; link < NumLinks; link++) begin : g_liveness
    // No link dies while it has taken a PHY word within the silence limit, while it is young, or
    // while an item of it waited for the router's grant in the last PendingClearCycles cycles
    a_dead_only_expired :
    assert property (@(posedge clk) disable iff (!rst_n) wm_mon_timeout[link] |-> $past(
        expired[link]
    ))
    else bw_sva_pkg::fail($sformatf("%m"));

    // A running link that has expired is dead in the next cycle
    a_expired_dead :
    assert property (@(posedge clk) disable iff (!rst_n) overdue_q[link] |-> wm_cfg_dead_mask[link])
    else bw_sva_pkg::fail($sformatf("%m"));
  end

  a_close_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(waited_q) < CloseBound)
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_watermark bw_watermark_sva #(
    .BaseCopies(BaseCopies)
) u_bw_watermark_sva (
    .clk(clk),
    .rst_n(local_rst_n),
    .rtr_wm_valid(rtr_wm_valid),
    .rtr_wm_time(rtr_wm_time),
    .rtr_wm_pending(rtr_wm_pending),
    .st_wm_run_start(st_wm_run_start),
    .st_wm_running(st_wm_running),
    .wm_st_close_valid(wm_st_close_valid),
    .wm_st_close_id(wm_st_close_id),
    .wm_cfg_dead_mask(wm_cfg_dead_mask),
    .wm_adm_passed(wm_adm_passed),
    .wm_mon_timeout(wm_mon_timeout),
    .rx_wm_activity(rx_wm_activity),
    .rx_wm_capture(rx_wm_capture),
    .rx_wm_age(rx_wm_age),
    .cfg_wm_link_timeout(cfg_wm_link_timeout),
    .st_wm_oldest_valid(st_wm_oldest_valid),
    .st_wm_oldest(st_wm_oldest),
    .wm_st_forecast_valid(wm_st_forecast_valid),
    .wm_st_forecast_id(wm_st_forecast_id),
    .wm_st_forecast(wm_st_forecast),
    .oldest_valid_q(oldest_valid_q),
    .oldest_q(oldest_q),
    .base_q(base_q),
    .oldest_closed(oldest_closed),
    .lane_hit_q(lane_hit_q),
    .link_time(link_time),
    .link_seen(link_seen),
    .cand_valid_q(cand_valid_q),
    .cand_q(cand_q)
);
