// Watermark tracker miter for the oldest-slice reset value

module equiv_miter
  import bw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [1:0] rtr_wm_valid,
    input link_time_t [1:0] rtr_wm_time,
    input link_mask_t rtr_wm_pending,
    input logic [NumLinks-1:0] rx_wm_activity,
    input logic [NumLinks-1:0] rx_wm_capture,
    input age_t [NumLinks-1:0] rx_wm_age,
    input logic [31:0] cfg_wm_link_timeout,
    input logic st_wm_run_start,
    input logic st_wm_running,
    input logic st_wm_oldest_valid,
    input wm_slice_t st_wm_oldest,
    input logic st_wm_cand_valid,
    input wm_candidate_t st_wm_cand
);

  `include "watermark_pair.svh"

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Reset in the first cycle only. A later reset puts both copies in the same state as the
  // first one, so it adds nothing, and leaving it out keeps the induction small.
  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q) assume (rst_n);
  end

  // Compare every output where the slice table reads it. The close ID is read only with its
  // valid.
  always_comb begin
    if (started_q && rst_n) begin
      assert (gold_close_valid == gate_close_valid);
      assert (!gold_close_valid || gold_close_id == gate_close_id);
      assert (gold_st_dead == gate_st_dead);
      assert (gold_cfg_dead == gate_cfg_dead);
      assert (gold_passed == gate_passed);
      assert (gold_timeout == gate_timeout);
      assert (gold_forecast_valid == gate_forecast_valid);
      assert (!gold_forecast_valid || (gold_forecast_id == gate_forecast_id &&
                                       gold_forecast == gate_forecast));
    end
  end

  // Relate the copies for induction. Only state derived from the oldest slice may differ, and
  // only while its valid is low.
  always_comb begin
    if (started_q && rst_n) begin
      assert (gold.oldest_valid_q == gate.oldest_valid_q);
      assert (!gold.oldest_valid_q || gold.oldest_q == gate.oldest_q);
      assert (gold.valid_s1 == gate.valid_s1);
      assert (!gold.valid_s1 || (gold.id_s1 == gate.id_s1 && gold.ticks_s1 == gate.ticks_s1 &&
                                 gold.mask_s1 == gate.mask_s1 &&
                                 gold.offset_s1 == gate.offset_s1));
      assert (gold.valid_s2 == gate.valid_s2);
      assert (!gold.valid_s2 || (gold.id_s2 == gate.id_s2 && gold.ready_s2 == gate.ready_s2 &&
                                 gold.live_s2 == gate.live_s2));
      assert (gold.valid_s3 == gate.valid_s3);
      assert (!gold.valid_s3 || (gold.id_s3 == gate.id_s3 &&
                                 gold.all_ready_s3 == gate.all_ready_s3 &&
                                 gold.any_live_s3 == gate.any_live_s3));
      assert (gold.close_valid_s4 == gate.close_valid_s4);
      assert (gold.held_seen_q == gate.held_seen_q);
      assert (gold.held_time_q == gate.held_time_q);
      assert (gold.lane_hit_q == gate.lane_hit_q);
      assert (gold.lane_time_q == gate.lane_time_q);
      assert (gold.seen_s1 == gate.seen_s1);
      assert (gold.passed_s2 == gate.passed_s2);
      assert (gold.dead_q == gate.dead_q);
      assert (gold.resumed_q == gate.resumed_q);
      assert (gold.timeout_q == gate.timeout_q);
      assert (gold.time_start_q == gate.time_start_q);
      assert (gold.count_start_q == gate.count_start_q);
    end
  end

  for (genvar link = 0; link < NumLinks; link++) begin : g_age
    always_comb begin
      if (started_q && rst_n) begin
        assert (gold.age_q[link] == gate.age_q[link]);
        assert (gold.silence_q[link] == gate.silence_q[link]);
        assert (gold.pending_clear_q[link] == gate.pending_clear_q[link]);
      end
    end
  end

  // The forecast pipeline loads from the oldest slice only while it is valid, so both copies
  // hold it equal at every cycle.
  always_comb begin
    if (started_q && rst_n) begin
      assert (gold.cand_valid_q == gate.cand_valid_q);
      assert (gold.cand_q == gate.cand_q);
      assert (gold.fc_valid_s1 == gate.fc_valid_s1);
      assert (gold.fc_end_s1 == gate.fc_end_s1);
      assert (gold.fc_newest_s1 == gate.fc_newest_s1);
      assert (gold.low_borrow_s1 == gate.low_borrow_s1);
      assert (gold.fc_valid_s7 == gate.fc_valid_s7);
      assert (gold.fc_id_s7 == gate.fc_id_s7);
      assert (gold.forecast_s7 == gate.forecast_s7);
    end
  end

  for (genvar link = 0; link < NumLinks; link++) begin : g_forecast
    always_comb begin
      if (started_q && rst_n) begin
        assert (gold.near_offset_s1[link] == gate.near_offset_s1[link]);
        assert (gold.middle_borrow_s1[link] == gate.middle_borrow_s1[link]);
        assert (gold.far_ahead_form_s1[link] == gate.far_ahead_form_s1[link]);
        assert (gold.far_behind_form_s1[link] == gate.far_behind_form_s1[link]);
        assert (!gold.valid_s1 || (gold.before_pick_s1[link] == gate.before_pick_s1[link] &&
                                   gold.beyond_pick_s1[link] == gate.beyond_pick_s1[link]));
        assert (gold.end_left_s2[link] == gate.end_left_s2[link]);
        assert (gold.depth_left[link] == gate.depth_left[link]);
      end
    end
  end

endmodule
