// Watermark tracker miter for the forecast's candidate load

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

  // Reset in the first cycle only, as in the oldest-slice proof
  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q) assume (rst_n);
  end

  // Compare every output where the slice table reads it. The close ID and the forecast are read
  // only with their valid.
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

  // The candidate's end and far side may be loaded without a base in the mutant, but a stage of
  // the forecast pipeline that carries a valid result holds equal values in both copies.
  always_comb begin
    if (started_q && rst_n) begin
      assert (!gold.fc_valid_s1 || (gold.fc_end_s1 == gate.fc_end_s1 &&
                                    gold.fc_newest_s1 == gate.fc_newest_s1));
      assert (!gold.fc_valid_s3 || gold.fc_waiting_s3 == gate.fc_waiting_s3);
      assert (!gold.fc_valid_s6 || (gold.end_max_s6 == gate.end_max_s6 &&
                                    gold.lead_min_s6 == gate.lead_min_s6));
      assert (!gold.fc_valid_s7 || gold.forecast_s7 == gate.forecast_s7);
    end
  end

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    always_comb begin
      if (started_q && rst_n) begin
        assert (!gold.fc_valid_s2 || (gold.end_left_s2[link] == gate.end_left_s2[link] &&
                                      gold.depth_left[link] == gate.depth_left[link]));
        assert (!gold.fc_valid_s3 || (gold.end_cycles_s3[link] == gate.end_cycles_s3[link] &&
                                      gold.depth_cycles_s3[link] == gate.depth_cycles_s3[link]));
        assert (!gold.fc_valid_s4 || (gold.end_term_s4[link] == gate.end_term_s4[link] &&
                                      gold.lead_term_s4[link] == gate.lead_term_s4[link]));
      end
    end
  end

  for (genvar group = 0; group < NumLinks / 4; group++) begin : g_group
    always_comb begin
      if (started_q && rst_n) begin
        assert (!gold.fc_valid_s5 || (gold.end_group_s5[group] == gate.end_group_s5[group] &&
                                      gold.lead_group_s5[group] == gate.lead_group_s5[group]));
      end
    end
  end

endmodule
