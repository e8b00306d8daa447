// Configuration and epoch controller

module bw_config
  import bw_pkg::*;
  import bw_reg_pkg::*;
(

    input logic clk,
    input logic rst_n,

    // Register access
    input logic apb_cfg_req_valid,
    input reg_req_t apb_cfg_req,
    output logic cfg_apb_rsp_valid,
    output reg_rsp_t cfg_apb_rsp,

    // Run control and commits
    output logic cfg_st_start,
    output run_start_t cfg_st_run,
    output cfg_set_t cfg_st_set,
    output logic cfg_st_stop,
    output logic cfg_bm_restart,
    output logic cfg_st_arm_valid,
    output arm_req_t cfg_st_arm,
    input logic st_cfg_arm_done,
    input logic st_cfg_arm_accepted,
    input reason_e st_cfg_arm_reason,
    input st_status_t st_cfg_status,

    // Local time load
    output logic cfg_tbase_load,
    output tick_time_t cfg_tbase_time,

    // Static settings
    output reg_data_t cfg_wm_link_timeout,
    output reg_data_t cfg_trig_latency,

    // Monitor registers and events
    output logic cfg_mon_req_valid,
    output reg_req_t cfg_mon_req,
    input logic mon_cfg_rsp_valid,
    input reg_rsp_t mon_cfg_rsp,
    output logic [3:0] cfg_mon_irq_events,
    input occupancy_t bm_cfg_occupancy,

    // Link, admission and trigger status
    input link_mask_t wm_cfg_dead_mask,
    input logic adm_cfg_overload,
    input link_mask_t adm_cfg_hold,
    input logic st_cfg_trig_busy
);

  logic local_rst_n;

  // Register the core reset inside the unit
  bw_reset_stage u_reset_stage (
      .clk(clk),
      .rst_n(rst_n),
      .rst_stage_n(local_rst_n)
  );

  localparam int unsigned ReserveW = 3;
  localparam int unsigned DistanceHalfW = SliceIdW / 2;
  localparam int unsigned RegStrbW = RegDataW / 8;

  typedef enum logic [1:0] {
    JOB_IDLE,
    JOB_VALIDATE,
    JOB_ARM
  } job_state_e;

  // Static and staged registers
  reg_data_t start_time_lo_q;
  reg_data_t start_time_hi_q;
  reg_data_t first_slice_id_q;
  reg_data_t link_timeout_q;
  reg_data_t trigger_latency_q;
  reg_data_t stage_slice_ticks_q;
  reg_data_t stage_window_q;
  reg_data_t stage_link_mask_q;
  reg_data_t stage_mode_q;
  reg_data_t stage_trigger_q;
  reg_data_t stage_uplinks_q;
  reg_data_t stage_policy_q;
  reg_data_t stage_high_q;
  reg_data_t stage_low_q;
  cfg_set_t stage_set;

  // START and COMMIT snapshot
  cfg_set_t snap_set_q;
  slice_id_t snap_target_q;
  slice_id_t snap_first_slice_id_q;
  tick_time_t snap_start_time_q;
  logic [TriggerLatencyW-1:0] snap_trigger_latency_q;
  logic snap_is_start_q;

  // Run and commit state
  job_state_e job_q;
  logic run_started_q;
  logic armed_q;
  logic drained_q;
  logic status_done_q;
  logic status_accepted_q;
  reason_e status_reason_q;
  epoch_t accepted_epoch_q;
  page_count_t pages_peak_q;

  // Set in force ahead of a commit's target, and the target's distance
  link_mask_t cur_mask_q;
  logic [ReserveW-1:0] cur_reserve_q;
  slice_id_t newest_q;
  logic [DistanceHalfW-1:0] target_distance_low_q;
  logic [DistanceHalfW-1:0] target_distance_high_q;
  logic target_borrow_q;
  logic [DistanceHalfW:0] distance_low;
  logic target_near_q;
  logic adds_links;
  logic arm_ready;

  // Pulsed outputs
  logic start_q;
  logic stop_q;
  logic restart_q;
  logic arm_valid_q;
  logic irq_accepted_q;
  logic irq_refused_q;
  logic irq_drained_q;

  // Register access
  reg_addr_t req_addr;
  reg_data_t req_wdata;
  logic [RegStrbW-1:0] req_strb;
  logic mon_window;
  logic mon_req;
  logic mon_req_valid_q;
  reg_req_t mon_req_q;
  logic own_req;
  logic req_write;
  logic req_acts;
  logic mapped;
  reg_data_t read_data;
  logic rsp_valid_q;
  reg_rsp_t rsp_q;

  // Register actions
  logic write_control;
  logic write_commit;
  logic commit_refused;
  logic latency_refused;
  logic run_draining;
  logic start_request;
  logic stop_request;
  logic commit_request;
  logic job_start;
  (* dont_touch *) logic val_start;
  (* dont_touch *) logic status_start;
  logic peak_clear;
  logic job_finish;
  logic job_accepted;
  reason_e job_reason;

  // Validation engine
  logic val_done;
  reason_e val_reason;
  logic [ReserveW-1:0] val_boundaries;

  // Merge writes under strobes
  function automatic reg_data_t merge_write(reg_data_t current, reg_data_t wdata,
                                            logic [RegStrbW-1:0] strb, reg_data_t mask);
    reg_data_t merged;
    for (int lane = 0; lane < RegStrbW; lane++) begin
      merged[lane*8+:8] = strb[lane] ? wdata[lane*8+:8] : current[lane*8+:8];
    end
    return merged & mask;
  endfunction

  // Split the address space
  assign req_addr = apb_cfg_req.addr;
  assign req_wdata = apb_cfg_req.wdata;
  assign req_strb = apb_cfg_req.strb;
  assign mon_window = (req_addr[RegAddrW-1:8] == AddrMonitorBase[RegAddrW-1:8]);
  assign mon_req = apb_cfg_req_valid && mon_window;
  assign own_req = apb_cfg_req_valid && !mon_window;
  assign req_write = own_req && apb_cfg_req.write;
  assign req_acts = req_write && (req_strb != '0);

  // Register the monitor request, so the monitor's decode and snapshot paths start at a flop
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      mon_req_valid_q <= 1'b0;
    end else begin
      mon_req_valid_q <= mon_req;
    end
  end

  always_ff @(posedge clk) begin
    if (mon_req) begin
      mon_req_q <= apb_cfg_req;
    end
  end

  assign cfg_mon_req_valid = mon_req_valid_q;
  assign cfg_mon_req = mon_req_q;

  // Decode the actions
  assign write_control = req_acts && (req_addr == AddrControl);
  assign write_commit = req_write && (req_addr == AddrCommit);
  assign commit_refused = write_commit && (job_q != JOB_IDLE);
  assign latency_refused = req_write && (req_addr == AddrTriggerLatency) && st_cfg_trig_busy;
  assign peak_clear = req_acts && (req_addr == AddrPagesPeak);

  assign run_draining = run_started_q && !st_cfg_status.running && !st_cfg_status.drained;
  assign start_request = write_control && req_wdata[ControlStartBit] &&
      !st_cfg_status.running && !run_draining && (job_q == JOB_IDLE);
  assign stop_request = write_control && req_wdata[ControlStopBit] &&
      !req_wdata[ControlStartBit] && st_cfg_status.running;
  assign commit_request = write_commit && (req_strb != '0) && (job_q == JOB_IDLE);
  assign job_start = start_request || commit_request;

  // Decode the validator's start apart from the snapshot enables, so its flops do not wait
  // behind their fan-out. dont_touch gives the copy gates of its own but also keeps buffers off
  // it, so it stays off job_start, which drives over a hundred loads.
  assign val_start = start_request || commit_request;

  // Decode a third copy for the job state and COMMIT_STATUS, which would otherwise wait behind
  // the snapshot enables as well.
  assign status_start = start_request || commit_request;

  // Write static and staged registers
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      start_time_lo_q <= '0;
      start_time_hi_q <= '0;
      first_slice_id_q <= '0;
      link_timeout_q <= ResetLinkTimeout;
      trigger_latency_q <= ResetTriggerLatency;
    end else if (req_write) begin
      case (req_addr)
        AddrStartTimeLo: begin
          start_time_lo_q <= merge_write(start_time_lo_q, req_wdata, req_strb, MaskStartTimeLo);
        end
        AddrStartTimeHi: begin
          start_time_hi_q <= merge_write(start_time_hi_q, req_wdata, req_strb, MaskStartTimeHi);
        end
        AddrFirstSliceId: begin
          first_slice_id_q <= merge_write(first_slice_id_q, req_wdata, req_strb, MaskFirstSliceId);
        end
        AddrLinkTimeout: begin
          link_timeout_q <= merge_write(link_timeout_q, req_wdata, req_strb, MaskLinkTimeout);
        end
        AddrTriggerLatency: begin
          if (!latency_refused) begin
            trigger_latency_q <=
                merge_write(trigger_latency_q, req_wdata, req_strb, MaskTriggerLatency);
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      stage_slice_ticks_q <= ResetStageSliceTicks;
      stage_window_q <= ResetStageWindow;
      stage_link_mask_q <= ResetStageLinkMask;
      stage_mode_q <= '0;
      stage_trigger_q <= '0;
      stage_uplinks_q <= ResetStageUplinks;
      stage_policy_q <= '0;
      stage_high_q <= ResetStageHigh;
      stage_low_q <= ResetStageLow;
    end else if (req_write) begin
      case (req_addr)
        AddrStageSliceTicks: begin
          stage_slice_ticks_q <=
              merge_write(stage_slice_ticks_q, req_wdata, req_strb, MaskStageSliceTicks);
        end
        AddrStageWindow: begin
          stage_window_q <= merge_write(stage_window_q, req_wdata, req_strb, MaskStageWindow);
        end
        AddrStageLinkMask: begin
          stage_link_mask_q <=
              merge_write(stage_link_mask_q, req_wdata, req_strb, MaskStageLinkMask);
        end
        AddrStageMode: begin
          stage_mode_q <= merge_write(stage_mode_q, req_wdata, req_strb, MaskStageMode);
        end
        AddrStageTrigger: begin
          stage_trigger_q <= merge_write(stage_trigger_q, req_wdata, req_strb, MaskStageTrigger);
        end
        AddrStageUplinks: begin
          stage_uplinks_q <= merge_write(stage_uplinks_q, req_wdata, req_strb, MaskStageUplinks);
        end
        AddrStagePolicy: begin
          stage_policy_q <= merge_write(stage_policy_q, req_wdata, req_strb, MaskStagePolicy);
        end
        AddrStageHigh: begin
          stage_high_q <= merge_write(stage_high_q, req_wdata, req_strb, MaskStageHigh);
        end
        AddrStageLow: begin
          stage_low_q <= merge_write(stage_low_q, req_wdata, req_strb, MaskStageLow);
        end
        default: begin
        end
      endcase
    end
  end

  // Assemble the staged set
  always_comb begin
    stage_set.slice_ticks = stage_slice_ticks_q[SliceTicksW-1:0];
    stage_set.depth = stage_window_q[DepthW-1:0];
    stage_set.link_mask = stage_link_mask_q[NumLinks-1:0];
    stage_set.mode = mode_e'(stage_mode_q[0]);
    stage_set.trigger_before = stage_trigger_q[StageTriggerBeforeLsb+:StageTriggerW];
    stage_set.trigger_after = stage_trigger_q[StageTriggerAfterLsb+:StageTriggerW];
    stage_set.uplinks = stage_uplinks_q[UplinkW:0];
    stage_set.policy = policy_e'(stage_policy_q[0]);
    stage_set.high = stage_high_q[PageCountW-1:0];
    stage_set.low = stage_low_q[PageCountW-1:0];
  end

  // Snapshot the set for validation
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      snap_set_q <= '0;
      snap_first_slice_id_q <= '0;
      snap_start_time_q <= '0;
      snap_trigger_latency_q <= '0;
      snap_is_start_q <= 1'b0;
    end else if (job_start) begin
      snap_set_q <= stage_set;
      snap_trigger_latency_q <= trigger_latency_q[TriggerLatencyW-1:0];
      snap_is_start_q <= start_request;
      if (start_request) begin
        snap_first_slice_id_q <= first_slice_id_q;
        snap_start_time_q <= {start_time_hi_q[TimeW-RegDataW-1:0], start_time_lo_q};
      end
    end
  end

  // Follow the write data while idle, so the target needs no address decode. The job holds it
  // from the cycle it starts.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      snap_target_q <= '0;
    end else if (job_q == JOB_IDLE) begin
      snap_target_q <= req_wdata;
    end
  end

  bw_config_validate u_validate (
      .clk(clk),
      .rst_n(local_rst_n),
      .cfg_val_start(val_start),
      .cfg_val_set(snap_set_q),
      .cfg_val_trig_latency(snap_trigger_latency_q),
      .val_cfg_done(val_done),
      .val_cfg_reason(val_reason),
      .val_cfg_boundaries(val_boundaries)
  );

  // Keep the accepted mask and reserve
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      cur_mask_q <= '0;
      cur_reserve_q <= '0;
    end else if (job_finish && job_accepted) begin
      cur_mask_q <= snap_set_q.link_mask;
      cur_reserve_q <= val_boundaries + 1'b1;
    end
  end

  // Measure the target distance in two halves. The upper half keeps the borrow of the lower
  // one apart, and the compare asks for an upper difference equal to that borrow, which is a
  // distance below 2^16.
  assign adds_links = (snap_set_q.link_mask & ~cur_mask_q) != '0;
  assign distance_low = {1'b0, snap_target_q[DistanceHalfW-1:0]} -
      {1'b0, newest_q[DistanceHalfW-1:0]};

  always_ff @(posedge clk) begin
    if (job_q == JOB_VALIDATE) begin
      newest_q <= st_cfg_status.newest_slice_id;
      target_distance_low_q <= distance_low[DistanceHalfW-1:0];
      target_borrow_q <= distance_low[DistanceHalfW];
      target_distance_high_q <= snap_target_q[SliceIdW-1:DistanceHalfW] -
          newest_q[SliceIdW-1:DistanceHalfW];
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      target_near_q <= 1'b0;
    end else begin
      target_near_q <= (job_q == JOB_VALIDATE) && !snap_is_start_q && st_cfg_status.running &&
          adds_links && target_distance_high_q == DistanceHalfW'(target_borrow_q) &&
          target_distance_low_q != '0 &&
          target_distance_low_q <= DistanceHalfW'(cur_reserve_q);
    end
  end

  assign arm_ready = val_done && (val_reason == REASON_NONE) && !snap_is_start_q && !target_near_q;

  // Sequence a START or COMMIT
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      job_q <= JOB_IDLE;
    end else begin
      case (job_q)
        JOB_IDLE: begin
          if (status_start) begin
            job_q <= JOB_VALIDATE;
          end
        end
        JOB_VALIDATE: begin
          if (val_done) begin
            job_q <= arm_ready ? JOB_ARM : JOB_IDLE;
          end
        end
        default: begin
          if (st_cfg_arm_done) begin
            job_q <= JOB_IDLE;
          end
        end
      endcase
    end
  end

  // Find the job outcome
  always_comb begin
    job_finish   = 1'b0;
    job_accepted = 1'b0;
    job_reason   = REASON_NONE;
    if (job_q == JOB_VALIDATE && val_done && !arm_ready) begin
      job_finish = 1'b1;
      job_accepted = (val_reason == REASON_NONE) && snap_is_start_q;
      job_reason   = (val_reason == REASON_NONE && !snap_is_start_q) ? REASON_TARGET_NEAR :
          val_reason;
    end else if (job_q == JOB_ARM && st_cfg_arm_done) begin
      job_finish   = 1'b1;
      job_accepted = st_cfg_arm_accepted;
      job_reason   = st_cfg_arm_accepted ? REASON_NONE : st_cfg_arm_reason;
    end
  end

  // Drive the run control pulses
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      start_q <= 1'b0;
      stop_q <= 1'b0;
      restart_q <= 1'b0;
      arm_valid_q <= 1'b0;
    end else begin
      start_q <= job_finish && job_accepted && snap_is_start_q;
      stop_q <= stop_request;
      restart_q <= start_request;
      arm_valid_q <= (job_q == JOB_VALIDATE) && arm_ready;
    end
  end

  assign cfg_st_start = start_q;
  assign cfg_st_stop = stop_q;
  assign cfg_bm_restart = restart_q;
  assign cfg_st_run.first_slice_id = snap_first_slice_id_q;
  assign cfg_st_run.start_time = snap_start_time_q;
  assign cfg_st_set = snap_set_q;
  assign cfg_st_arm_valid = arm_valid_q;
  assign cfg_st_arm.target = snap_target_q;
  assign cfg_st_arm.set = snap_set_q;
  assign cfg_tbase_load = start_q;
  assign cfg_tbase_time = snap_start_time_q;

  // Record the outcome for COMMIT_STATUS
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      status_done_q <= 1'b0;
      status_accepted_q <= 1'b0;
      status_reason_q <= REASON_NONE;
    end else if (status_start) begin
      status_done_q <= 1'b0;
      status_accepted_q <= 1'b0;
      status_reason_q <= REASON_NONE;
    end else if (job_finish) begin
      status_done_q <= 1'b1;
      status_accepted_q <= job_accepted;
      status_reason_q <= job_reason;
    end
  end

  // Count the accepted sets. A job never finishes in the cycle that starts one, so the count
  // needs no start decode.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      accepted_epoch_q <= '0;
    end else if (job_finish && job_accepted) begin
      accepted_epoch_q <= snap_is_start_q ? '0 : accepted_epoch_q + 1'b1;
    end
  end

  // Track run and armed commit
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      run_started_q <= 1'b0;
    end else if (start_q) begin
      run_started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      armed_q <= 1'b0;
    end else if (job_finish && job_accepted) begin
      armed_q <= !snap_is_start_q;
    end else if (armed_q && st_cfg_status.opened_epoch == accepted_epoch_q) begin
      armed_q <= 1'b0;
    end
  end

  // Raise the interrupt events
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      drained_q <= 1'b0;
      irq_accepted_q <= 1'b0;
      irq_refused_q <= 1'b0;
      irq_drained_q <= 1'b0;
    end else begin
      drained_q <= st_cfg_status.drained;
      irq_accepted_q <= job_finish && job_accepted;
      irq_refused_q <= job_finish && !job_accepted;
      irq_drained_q <= st_cfg_status.drained && !drained_q;
    end
  end

  assign cfg_mon_irq_events = {1'b0, irq_drained_q, irq_refused_q, irq_accepted_q};

  // Keep the peak page count
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      pages_peak_q <= '0;
    end else if (peak_clear || bm_cfg_occupancy.used > pages_peak_q) begin
      pages_peak_q <= bm_cfg_occupancy.used;
    end
  end

  assign cfg_wm_link_timeout = link_timeout_q;
  assign cfg_trig_latency = trigger_latency_q;

  // Read the registers
  always_comb begin
    mapped = 1'b1;
    read_data = '0;
    case (req_addr)
      AddrId: read_data = ResetId;
      AddrVersion: read_data = ResetVersion;
      AddrControl: read_data = '0;
      AddrStatus: begin
        read_data[StatusRunningBit] = st_cfg_status.running;
        read_data[StatusDrainedBit] = st_cfg_status.drained;
        read_data[StatusCommitBusyBit] = (job_q != JOB_IDLE);
        read_data[StatusCommitArmedBit] = armed_q;
        read_data[StatusOpenSlicesLsb+:StatusOpenSlicesW] = st_cfg_status.open_count;
        read_data[StatusOverloadBit] = adm_cfg_overload;
        read_data[StatusHoldBit] = |adm_cfg_hold;
      end
      AddrStartTimeLo: read_data = start_time_lo_q;
      AddrStartTimeHi: read_data = start_time_hi_q;
      AddrFirstSliceId: read_data = first_slice_id_q;
      AddrLinkTimeout: read_data = link_timeout_q;
      AddrTriggerLatency: read_data = trigger_latency_q;
      AddrStageSliceTicks: read_data = stage_slice_ticks_q;
      AddrStageWindow: read_data = stage_window_q;
      AddrStageLinkMask: read_data = stage_link_mask_q;
      AddrStageMode: read_data = stage_mode_q;
      AddrStageTrigger: read_data = stage_trigger_q;
      AddrStageUplinks: read_data = stage_uplinks_q;
      AddrStagePolicy: read_data = stage_policy_q;
      AddrStageHigh: read_data = stage_high_q;
      AddrStageLow: read_data = stage_low_q;
      AddrCommit: read_data = '0;
      AddrCommitStatus: begin
        read_data[CommitStatusBusyBit] = (job_q != JOB_IDLE);
        read_data[CommitStatusDoneBit] = status_done_q;
        read_data[CommitStatusAcceptedBit] = status_accepted_q;
        read_data[CommitStatusReasonLsb+:CommitStatusReasonW] = status_reason_q;
        read_data[CommitStatusEpochLsb+:EpochW] = accepted_epoch_q;
      end
      AddrEpoch: begin
        read_data[EpochOpenedLsb+:EpochW]  = st_cfg_status.opened_epoch;
        read_data[EpochEmittedLsb+:EpochW] = st_cfg_status.emitted_epoch;
      end
      AddrNewestSlice: read_data = st_cfg_status.newest_slice_id;
      AddrPagesUsed: read_data = reg_data_t'(bm_cfg_occupancy.used);
      AddrPagesFree: read_data = reg_data_t'(bm_cfg_occupancy.free);
      AddrPagesLost: read_data = reg_data_t'(bm_cfg_occupancy.lost);
      AddrPagesPeak: read_data = reg_data_t'(pages_peak_q);
      AddrDeadLinks: read_data = reg_data_t'(wm_cfg_dead_mask);
      AddrHoldLinks: read_data = reg_data_t'(adm_cfg_hold);
      default: mapped = 1'b0;
    endcase
  end

  // Answer the request
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= own_req || mon_cfg_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (own_req) begin
      rsp_q.error <= !mapped || commit_refused || latency_refused;
      rsp_q.rdata <= (!mapped || apb_cfg_req.write) ? '0 : read_data;
    end else if (mon_cfg_rsp_valid) begin
      rsp_q <= mon_cfg_rsp;
    end
  end

  assign cfg_apb_rsp_valid = rsp_valid_q;
  assign cfg_apb_rsp = rsp_q;

endmodule
