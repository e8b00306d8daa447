// Configuration checker

module bw_config_sva
  import bw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic apb_cfg_req_valid,
    input logic mon_window,
    input logic cfg_apb_rsp_valid,
    input reg_rsp_t cfg_apb_rsp,
    input logic cfg_mon_req_valid,
    input logic mon_cfg_rsp_valid,
    input logic cfg_st_start,
    input logic cfg_st_arm_valid,
    input logic cfg_tbase_load,
    input logic st_cfg_arm_done,
    input logic job_start,
    input logic val_start,
    input logic status_start,
    input logic validating,
    input logic arming,
    input logic val_done,
    input logic val_accepted,
    input slice_id_t target_distance,
    input slice_id_t target_difference,
    input occupancy_t bm_cfg_occupancy,
    input page_count_t pages_peak_q,
    input logic latency_refused,
    input logic [31:0] trigger_latency_q
);

  localparam int unsigned MaxValidateCycles = 64;

  // Check the response timing
  a_monitor_answers :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_mon_req_valid |=> mon_cfg_rsp_valid)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_monitor_asked :
  assert property (@(posedge clk) disable iff (!rst_n) mon_cfg_rsp_valid |-> $past(
      cfg_mon_req_valid
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_register_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_cfg_req_valid && !mon_window |=> cfg_apb_rsp_valid)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_monitor_request_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_cfg_req_valid && mon_window |=> cfg_mon_req_valid)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_monitor_register_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_cfg_req_valid && mon_window |-> ##3 cfg_apb_rsp_valid)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Start the validator with every job
  a_validator_start_copy :
  assert property (@(posedge clk) disable iff (!rst_n) val_start == job_start)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_status_start_copy :
  assert property (@(posedge clk) disable iff (!rst_n) status_start == job_start)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Bound the validation
  a_validate_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      validating
  ) |-> ##[1:MaxValidateCycles] val_done)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The distance to the target takes three cycles of validation to be current
  a_distance_current :
  assert property (@(posedge clk) disable iff (!rst_n) val_done && val_accepted |-> $past(
      validating, 3
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  // The two halves of the distance give the full difference. The first cycle of a job is left
  // out, because the newest slice register is not reset.
  a_distance_halves :
  assert property (@(posedge clk) disable iff (!rst_n) validating && $past(
      validating
  ) |=> target_distance == $past(
      target_difference
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_done_while_validating :
  assert property (@(posedge clk) disable iff (!rst_n) val_done |-> validating)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Check the run control pulses
  a_start_loads_time :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_st_start |-> cfg_tbase_load)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_start_or_arm :
  assert property (@(posedge clk) disable iff (!rst_n) !(cfg_st_start && cfg_st_arm_valid))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_arm_once :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_st_arm_valid |-> arming)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_arm_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) st_cfg_arm_done |-> arming)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Refuse a latency change while triggered slices depend on it
  a_latency_refused_error :
  assert property (@(posedge clk) disable iff (!rst_n)
                   latency_refused |=> cfg_apb_rsp_valid && cfg_apb_rsp.error)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_latency_refused_kept :
  assert property (@(posedge clk) disable iff (!rst_n) latency_refused |=> $stable(
      trigger_latency_q
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Keep the peak at or above the occupancy
  a_peak_holds :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> pages_peak_q >= $past(
      bm_cfg_occupancy.used
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_config bw_config_sva u_bw_config_sva (
    .clk(clk),
    .rst_n(local_rst_n),
    .apb_cfg_req_valid(apb_cfg_req_valid),
    .mon_window(mon_window),
    .cfg_apb_rsp_valid(cfg_apb_rsp_valid),
    .cfg_apb_rsp(cfg_apb_rsp),
    .cfg_mon_req_valid(cfg_mon_req_valid),
    .mon_cfg_rsp_valid(mon_cfg_rsp_valid),
    .cfg_st_start(cfg_st_start),
    .cfg_st_arm_valid(cfg_st_arm_valid),
    .cfg_tbase_load(cfg_tbase_load),
    .st_cfg_arm_done(st_cfg_arm_done),
    .job_start(job_start),
    .val_start(val_start),
    .status_start(status_start),
    .validating(job_q == JOB_VALIDATE),
    .arming(job_q == JOB_ARM),
    .val_done(val_done),
    .val_accepted(val_reason == REASON_NONE),
    .target_distance({
      target_distance_high_q - DistanceHalfW'(target_borrow_q), target_distance_low_q
    }),
    .target_difference(snap_target_q - newest_q),
    .bm_cfg_occupancy(bm_cfg_occupancy),
    .pages_peak_q(pages_peak_q),
    .latency_refused(latency_refused),
    .trigger_latency_q(trigger_latency_q)
);
