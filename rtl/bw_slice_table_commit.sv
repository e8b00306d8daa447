// Slice table commits and parameter sets

module bw_slice_table_commit
  import bw_pkg::*;
  import bw_slice_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Run control and commits
    input run_start_t cfg_st_run,
    input cfg_set_t cfg_st_set,
    input logic cfg_st_arm_valid,
    input arm_req_t cfg_st_arm,
    output logic st_cfg_arm_done,
    output logic st_cfg_arm_accepted,
    output reason_e st_cfg_arm_reason,
    input logic rtr_st_drop_valid,

    // Run state and opens
    input logic st_commit_start,
    input logic st_commit_stop,
    input logic st_commit_started,
    input logic st_commit_running,
    input logic st_commit_open,

    // Next slice
    output logic commit_st_next_ready,
    output logic commit_st_next_ready_d,
    output logic commit_st_next_load,
    output slice_id_t commit_st_next_id,
    output tick_time_t commit_st_next_start,
    output cfg_set_t commit_st_next_set,
    output link_mask_t commit_st_next_mask,
    output epoch_t commit_st_next_epoch,
    output depth_t commit_st_next_depth_d,

    // Newest open slice
    output slice_id_t commit_st_newest_id,
    output cfg_set_t commit_st_cur_set,
    output epoch_t commit_st_cur_epoch,

    // Armed set
    output logic commit_st_armed,
    output mode_e commit_st_armed_mode,
    output link_mask_t commit_st_armed_mask,
    output logic commit_st_arm_accept,
    output mode_e commit_st_arm_mode,
    output trigger_ticks_t commit_st_arm_before
);

  localparam int unsigned TimeHighW = TimeW - SliceTicksW;
  localparam int unsigned HighHalfW = TimeHighW / 2;

  // Parameter sets and commits
  cfg_set_t cur_set_q;
  epoch_t cur_epoch_q;
  logic armed_q;
  slice_id_t armed_target_q;
  cfg_set_t armed_set_q;

  // Next slice, prepared a cycle ahead of its open
  slice_id_t next_id_q;
  tick_time_t next_start_q;
  cfg_set_t next_set_q;
  (* keep *) link_mask_t next_mask_port_q;
  epoch_t next_epoch_q;
  logic next_armed_q;
  logic next_ready_q;
  logic next_ready_d;
  logic next_armed_d;
  logic next_load;
  depth_t next_depth_d;
  slice_id_t newest_id_q;
  tick_time_t next_end_q;
  (* keep *) logic [SliceTicksW:0] end_low_current;
  (* keep *) logic [SliceTicksW:0] end_low_armed;
  logic [SliceTicksW:0] end_low_sum;
  (* keep *) logic [HighHalfW-1:0] end_high_lower_inc;
  (* keep *) logic [TimeHighW-HighHalfW-1:0] end_high_upper_inc;
  logic [TimeHighW-1:0] end_high_inc;
  logic [TimeHighW-1:0] end_high_sum;

  // Commit arming
  logic arm_valid_s1;
  arm_req_t arm_s1;
  logic arm_rest_below;
  logic arm_rest_above;
  logic arm_rest_below_first;
  logic arm_behind_now;
  logic arm_behind_step;
  logic arm_behind_first;
  logic arm_start_s1;
  logic arm_open_s1;
  logic arm_behind_now_s1;
  logic arm_behind_step_s1;
  logic arm_behind_first_s1;
  logic arm_equal_now_s1;
  logic arm_equal_step_s1;
  logic arm_equal_first_s1;
  logic arm_behind_s1;
  logic arm_equal_s1;
  logic arm_target_opened_s1;
  logic arm_busy_s1;
  logic arm_accept_s1;
  reason_e arm_reason_s1;
  logic arm_done_q;
  logic arm_accepted_q;
  reason_e arm_reason_q;

  // Whether the bits of one ID below its top bit are below those of another
  function automatic logic id_rest_below(logic [SliceIdW-2:0] left, logic [SliceIdW-2:0] right);
    return (left[SliceIdW-2:SliceIdHalfW] < right[SliceIdW-2:SliceIdHalfW]) ||
        ((left[SliceIdW-2:SliceIdHalfW] == right[SliceIdW-2:SliceIdHalfW]) &&
         (left[SliceIdHalfW-1:0] < right[SliceIdHalfW-1:0]));
  endfunction

  // Pick the next set
  assign next_armed_d = armed_q && (armed_target_q == next_id_q);
  assign next_load = !next_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_set_q   <= '0;
      next_epoch_q <= '0;
      next_armed_q <= 1'b0;
    end else if (next_load) begin
      next_set_q   <= next_armed_d ? armed_set_q : cur_set_q;
      next_epoch_q <= cur_epoch_q + EpochW'(next_armed_d);
      next_armed_q <= next_armed_d;
    end
  end

  // Load a copy of the next link mask that drives only the router's port, kept apart from
  // next_set_q by its keep attribute, because the set's own flops reach the port only behind the
  // buffers of their fan-out inside the table.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_mask_port_q <= '0;
    end else if (next_load) begin
      next_mask_port_q <= next_armed_d ? armed_set_q.link_mask : cur_set_q.link_mask;
    end
  end

  // Form the depth that the next set holds after this edge
  assign next_depth_d = !next_load ? next_set_q.depth :
      next_armed_d ? armed_set_q.depth : cur_set_q.depth;

  // Invalidate a stale set
  assign next_ready_d = !(st_commit_open || arm_accept_s1 || st_commit_start || rtr_st_drop_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_ready_q <= 1'b0;
    end else begin
      next_ready_q <= next_ready_d;
    end
  end

  // Form the end of the next slice while its set loads, so that an open only moves it into the
  // start. Every change of the start is followed by a load, because it comes with an open or
  // START. The short add is formed for both sets and the increment beside them in two halves,
  // each chosen late. The sums and halves are kept, or synthesis moves the set select ahead of
  // one carry chain and builds the increment as a 36-bit ripple.
  assign end_low_current = {1'b0, next_start_q[SliceTicksW-1:0]} + {1'b0, cur_set_q.slice_ticks};
  assign end_low_armed = {1'b0, next_start_q[SliceTicksW-1:0]} + {1'b0, armed_set_q.slice_ticks};
  assign end_low_sum = next_armed_d ? end_low_armed : end_low_current;
  assign end_high_lower_inc = next_start_q[SliceTicksW+:HighHalfW] + 1'b1;
  assign end_high_upper_inc = next_start_q[TimeW-1:SliceTicksW+HighHalfW] + 1'b1;
  assign end_high_inc = {
    (&next_start_q[SliceTicksW+:HighHalfW]) ? end_high_upper_inc :
        next_start_q[TimeW-1:SliceTicksW+HighHalfW],
    end_high_lower_inc
  };
  assign end_high_sum = end_low_sum[SliceTicksW] ? end_high_inc : next_start_q[TimeW-1:SliceTicksW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_end_q <= '0;
    end else if (next_load) begin
      next_end_q <= {end_high_sum, end_low_sum[SliceTicksW-1:0]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_id_q <= '0;
      next_start_q <= '0;
      newest_id_q <= '0;
      cur_set_q <= '0;
      cur_epoch_q <= '0;
    end else if (st_commit_start) begin
      next_id_q <= cfg_st_run.first_slice_id;
      next_start_q <= cfg_st_run.start_time;
      cur_set_q <= cfg_st_set;
      cur_epoch_q <= '0;
    end else if (st_commit_open) begin
      next_id_q <= slice_id_step(next_id_q);
      next_start_q <= next_end_q;
      newest_id_q <= next_id_q;
      cur_set_q <= next_set_q;
      cur_epoch_q <= next_epoch_q;
    end
  end

  // Register the arm request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid_s1 <= 1'b0;
    end else begin
      arm_valid_s1 <= cfg_st_arm_valid;
    end
  end

  // Judge the target against each ID that the next slice can have after this edge: the same,
  // the next one after an open, or the first after START. The sign of the target less an ID is
  // the top bits' difference and the borrow of the rest, and the target less the ID after it
  // borrows where the rest of the target is not above the ID's. The rest is compared in 16-bit
  // parts, because synthesis builds each part as a ripple.
  assign arm_rest_below = id_rest_below(cfg_st_arm.target[SliceIdW-2:0], next_id_q[SliceIdW-2:0]);
  assign arm_rest_above = id_rest_below(next_id_q[SliceIdW-2:0], cfg_st_arm.target[SliceIdW-2:0]);
  assign arm_rest_below_first = id_rest_below(
      cfg_st_arm.target[SliceIdW-2:0], cfg_st_run.first_slice_id[SliceIdW-2:0]
  );

  assign arm_behind_now = cfg_st_arm.target[SliceIdW-1] ^ next_id_q[SliceIdW-1] ^ arm_rest_below;
  assign arm_behind_step = cfg_st_arm.target[SliceIdW-1] ^ !next_id_q[SliceIdW-1] ^ arm_rest_above;
  assign arm_behind_first = cfg_st_arm.target[SliceIdW-1] ^ cfg_st_run.first_slice_id[SliceIdW-1] ^
      arm_rest_below_first;

  always_ff @(posedge clk) begin
    if (cfg_st_arm_valid) begin
      arm_s1 <= cfg_st_arm;
      arm_behind_now_s1 <= arm_behind_now;
      arm_behind_step_s1 <= arm_behind_step;
      arm_behind_first_s1 <= arm_behind_first;
      arm_equal_now_s1 <= cfg_st_arm.target == next_id_q;
      arm_equal_step_s1 <= slice_id_follows(next_id_q, cfg_st_arm.target);
      arm_equal_first_s1 <= cfg_st_arm.target == cfg_st_run.first_slice_id;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_start_s1 <= 1'b0;
      arm_open_s1  <= 1'b0;
    end else begin
      arm_start_s1 <= st_commit_start;
      arm_open_s1  <= st_commit_open;
    end
  end

  // Decide the arm request. Its terms only select, so the open and the accept that follow from
  // it do not wait for a 32-bit difference.
  assign arm_behind_s1 = arm_start_s1 ? arm_behind_first_s1 :
      arm_open_s1 ? arm_behind_step_s1 : arm_behind_now_s1;
  assign arm_equal_s1 = arm_start_s1 ? arm_equal_first_s1 :
      arm_open_s1 ? arm_equal_step_s1 : arm_equal_now_s1;

  assign arm_target_opened_s1 = st_commit_started &&
      (arm_behind_s1 || (st_commit_open && arm_equal_s1));
  assign arm_busy_s1 = armed_q && !(st_commit_open && next_armed_q);

  always_comb begin
    arm_reason_s1 = REASON_NONE;
    if (arm_target_opened_s1) begin
      arm_reason_s1 = REASON_TARGET_OPENED;
    end else if (arm_busy_s1) begin
      arm_reason_s1 = REASON_ARMED;
    end else if (!st_commit_running) begin
      arm_reason_s1 = REASON_NOT_RUNNING;
    end
  end

  assign arm_accept_s1 = arm_valid_s1 && (arm_reason_s1 == REASON_NONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_done_q <= 1'b0;
      arm_accepted_q <= 1'b0;
      arm_reason_q <= REASON_NONE;
    end else begin
      arm_done_q <= arm_valid_s1;
      if (arm_valid_s1) begin
        arm_accepted_q <= arm_accept_s1;
        arm_reason_q   <= arm_reason_s1;
      end
    end
  end

  // Hold the armed set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (st_commit_start || st_commit_stop) begin
      armed_q <= 1'b0;
    end else if (arm_accept_s1) begin
      armed_q <= 1'b1;
    end else if (st_commit_open && next_armed_q) begin
      armed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_target_q <= '0;
      armed_set_q <= '0;
    end else if (arm_accept_s1) begin
      armed_target_q <= arm_s1.target;
      armed_set_q <= arm_s1.set;
    end
  end

  // Drive outputs
  assign st_cfg_arm_done = arm_done_q;
  assign st_cfg_arm_accepted = arm_accepted_q;
  assign st_cfg_arm_reason = arm_reason_q;

  assign commit_st_next_ready = next_ready_q;
  assign commit_st_next_ready_d = next_ready_d;
  assign commit_st_next_load = next_load;
  assign commit_st_next_id = next_id_q;
  assign commit_st_next_start = next_start_q;
  assign commit_st_next_set = next_set_q;
  assign commit_st_next_mask = next_mask_port_q;
  assign commit_st_next_epoch = next_epoch_q;
  assign commit_st_next_depth_d = next_depth_d;

  assign commit_st_newest_id = newest_id_q;
  assign commit_st_cur_set = cur_set_q;
  assign commit_st_cur_epoch = cur_epoch_q;

  assign commit_st_armed = armed_q;
  assign commit_st_armed_mode = armed_set_q.mode;
  assign commit_st_armed_mask = armed_set_q.link_mask;
  assign commit_st_arm_accept = arm_accept_s1;
  assign commit_st_arm_mode = arm_s1.set.mode;
  assign commit_st_arm_before = arm_s1.set.trigger_before;

endmodule
