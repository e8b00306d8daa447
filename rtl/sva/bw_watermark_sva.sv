// Watermark tracker checker

module bw_watermark_sva
  import bw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [1:0] rtr_wm_valid,
    input link_time_t [1:0] rtr_wm_time,
    input logic st_wm_run_start,
    input logic st_wm_running,
    input logic wm_st_close_valid,
    input slice_id_t wm_st_close_id,
    input link_mask_t wm_cfg_dead_mask,
    input link_mask_t wm_adm_passed,
    input logic [NumLinks-1:0] wm_mon_timeout,
    input logic wm_st_forecast_valid,
    input slice_id_t wm_st_forecast_id,
    input forecast_t wm_st_forecast,

    // Internal state
    input logic oldest_valid_q,
    input wm_slice_t oldest_q,
    input logic oldest_closed,
    input tick_time_t [NumLinks-1:0] link_time_q,
    input logic [NumLinks-1:0] link_seen_q,
    input logic cand_valid_q,
    input wm_candidate_t cand_q
);

  localparam int unsigned ResultDelay = 4;
  localparam int unsigned ForecastDelay = 7;

  // Router lanes carry different links
  a_lanes_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   &rtr_wm_valid |-> rtr_wm_time[0].link != rtr_wm_time[1].link)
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
    assert property (@(posedge clk) disable iff (!rst_n) link_seen_q[link] && $past(
        link_seen_q[link]
    ) |-> link_time_q[link] >= $past(
        link_time_q[link]
    ))
    else bw_sva_pkg::fail($sformatf("%m"));
  end

endmodule

bind bw_watermark bw_watermark_sva u_bw_watermark_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rtr_wm_valid(rtr_wm_valid),
    .rtr_wm_time(rtr_wm_time),
    .st_wm_run_start(st_wm_run_start),
    .st_wm_running(st_wm_running),
    .wm_st_close_valid(wm_st_close_valid),
    .wm_st_close_id(wm_st_close_id),
    .wm_cfg_dead_mask(wm_cfg_dead_mask),
    .wm_adm_passed(wm_adm_passed),
    .wm_mon_timeout(wm_mon_timeout),
    .wm_st_forecast_valid(wm_st_forecast_valid),
    .wm_st_forecast_id(wm_st_forecast_id),
    .wm_st_forecast(wm_st_forecast),
    .oldest_valid_q(oldest_valid_q),
    .oldest_q(oldest_q),
    .oldest_closed(oldest_closed),
    .link_time_q(link_time_q),
    .link_seen_q(link_seen_q),
    .cand_valid_q(cand_valid_q),
    .cand_q(cand_q)
);
