// Dead link closure harness

module bw_closure_formal
  import bw_pkg::*;
#(
    parameter int unsigned Links = 3,
    parameter int unsigned Timeout = 4,
    parameter int unsigned Depth = 2,
    parameter int unsigned CloseBound = 7
) (
    input logic clk,
    input logic rst_n,

    // Router link times, receiver activity and newest-time captures
    input logic [1:0] env_time_valid,
    input link_time_t [1:0] env_time,
    input logic [NumLinks-1:0] env_activity,
    input logic [NumLinks-1:0] env_capture,
    input age_t [NumLinks-1:0] env_age,

    // Links with an item not yet granted by the router
    input link_mask_t env_pending,

    // The silent link stops for good once this rises
    input logic env_silence,

    // Window opens and the other close reasons
    input logic env_open,
    input logic env_beyond,
    input window_tag_t env_beyond_tag,
    input logic env_force,
    input logic env_drainable,

    // Run settings, taken while in reset
    input slice_id_t env_first_id,
    input tick_time_t env_start_time,
    input slice_ticks_t env_slice_ticks,
    input link_mask_t env_link_mask,
    input link_t env_silent_link
);

  localparam int unsigned SilenceW = $clog2(SilenceLimit) + 1;
  localparam int unsigned PendingClearW = $clog2(PendingClearCycles) + 1;

  // A silent link's last items leave the router within this many cycles of its silence
  localparam int unsigned DrainLimit = 32;

  // Times stay in a range small enough for the solvers, which still holds several slices
  localparam int unsigned TicksLimit = 64;
  localparam int unsigned TimeLimit = 4096;

  slice_id_t first_id;
  tick_time_t run_start_time;
  slice_ticks_t slice_ticks;
  link_mask_t link_mask;
  link_t silent_link;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_id <= env_first_id;
      run_start_time <= env_start_time;
      slice_ticks <= env_slice_ticks;
      link_mask <= env_link_mask;
      silent_link <= env_silent_link;
    end
  end

  // Start in reset, then start the run once
  // Reset in the first cycle, START once the units have left their reset stage
  localparam int unsigned BootCycles = ResetStages + 3;

  logic [BootCycles-1:0] boot_q = BootCycles'(1);
  logic first_q;
  logic second_q;
  logic third_q;

  always_ff @(posedge clk) begin
    boot_q <= {boot_q[BootCycles-2:0], 1'b0};
  end

  assign first_q = boot_q[0];
  assign second_q = boot_q[ResetStages+1];
  assign third_q = boot_q[ResetStages+2];

  // Register the reset as the units do
  logic unit_rst_n;

  bw_reset_stage u_reset_stage (
      .clk(clk),
      .rst_n(rst_n),
      .rst_stage_n(unit_rst_n)
  );

  always_comb begin
    if (first_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // Slice settings in range, and a live link besides the silent one
  always_comb begin
    assume (slice_ticks >= slice_ticks_t'(MinSliceTicks));
    assume (slice_ticks <= slice_ticks_t'(TicksLimit));
    assume (run_start_time < tick_time_t'(TimeLimit));
    assume (silent_link < link_t'(Links));
    assume ((link_mask >> Links) == '0);
    assume ((link_mask & ~(link_mask_t'(1) << silent_link)) != '0);
  end

  // Silence is for good
  logic silent_q;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) silent_q <= 1'b0;
    else if (env_silence) silent_q <= 1'b1;
  end

  // Drive link times as the router does, and only for the links under proof
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      if (env_time_valid[lane]) begin
        assume (env_time[lane].link < link_t'(Links));
        assume (env_time[lane].tick_time < tick_time_t'(2 * TimeLimit));
        if (silent_q || env_silence) assume (env_time[lane].link != silent_link);
      end
    end
    if (env_time_valid == 2'b11) assume (env_time[0].link != env_time[1].link);
    if (silent_q || env_silence) assume (!env_activity[silent_link] && !env_capture[silent_link]);
  end

  // Once silent, the link takes no new items, so its pending flag falls once and stays low, and
  // it falls within DrainLimit cycles
  logic drained_q;
  logic [5:0] draining_q;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      drained_q  <= 1'b0;
      draining_q <= '0;
    end else if (silent_q || env_silence) begin
      if (!env_pending[silent_link]) drained_q <= 1'b1;
      if (32'(draining_q) < DrainLimit) draining_q <= draining_q + 1'b1;
    end
  end

  always_comb begin
    if (drained_q || 32'(draining_q) >= DrainLimit) assume (!env_pending[silent_link]);
  end

  // Age, silence and pending-clear count of every link. The run start counts as a word, a
  // capture and a pending item, in its own cycle and the next. A live link may lag by any age
  // but keeps inside the silence limit.
  age_t [Links-1:0] age_q;
  logic [Links-1:0][SilenceW-1:0] silence_q;
  logic [Links-1:0][PendingClearW-1:0] pending_clear_q;
  logic [Links-1:0] expired;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      age_q <= '0;
      silence_q <= '0;
      pending_clear_q <= '0;
    end else begin
      for (int link = 0; link < Links; link++) begin
        if (second_q || third_q) age_q[link] <= '0;
        else if (env_capture[link]) age_q[link] <= env_age[link];
        else if (age_q[link] != '1) age_q[link] <= age_q[link] + 1'b1;

        if (second_q || third_q || env_activity[link]) silence_q[link] <= '0;
        else if (32'(silence_q[link]) < SilenceLimit) silence_q[link] <= silence_q[link] + 1'b1;

        if (second_q || third_q || env_pending[link]) pending_clear_q[link] <= '0;
        else if (32'(pending_clear_q[link]) < PendingClearCycles) begin
          pending_clear_q[link] <= pending_clear_q[link] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int link = 0; link < Links; link++) begin
      expired[link] = age_q[link] >= age_t'(Timeout) && 32'(silence_q[link]) >= SilenceLimit &&
          32'(pending_clear_q[link]) >= PendingClearCycles;
      if (link_t'(link) != silent_link) assume (32'(silence_q[link]) + 1 < SilenceLimit);
    end
  end

  // Latest time of every link
  logic [Links-1:0] seen_q;
  tick_time_t [Links-1:0] latest_q;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      seen_q   <= '0;
      latest_q <= '0;
    end else if (second_q) begin
      seen_q <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        for (int link = 0; link < Links; link++) begin
          if (env_time_valid[lane] && env_time[lane].link == link_t'(link) &&
              (!seen_q[link] || env_time[lane].tick_time >= latest_q[link])) begin
            seen_q[link]   <= 1'b1;
            latest_q[link] <= env_time[lane].tick_time;
          end
        end
      end
    end
  end

  // Window of the rest of the slice table
  slice_id_t next_id_q;
  tick_time_t next_start_q;
  tick_time_t oldest_start_q;
  logic running_q;
  logic open_fire;
  logic window_open_valid;
  logic window_close_valid;
  logic window_unclosed;
  slice_id_t window_oldest_id;
  depth_t window_open_count;
  logic window_close_fire;

  assign open_fire = running_q && env_open && !window_open_valid &&
      window_open_count < depth_t'(Depth);

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      running_q <= 1'b0;
      next_id_q <= '0;
      next_start_q <= '0;
      oldest_start_q <= '0;
    end else if (second_q) begin
      running_q <= 1'b1;
      next_id_q <= first_id;
      next_start_q <= run_start_time;
      oldest_start_q <= run_start_time;
    end else begin
      if (open_fire) begin
        next_id_q <= next_id_q + 1'b1;
        next_start_q <= next_start_q + tick_time_t'(slice_ticks);
      end
      if (window_close_fire) oldest_start_q <= oldest_start_q + tick_time_t'(slice_ticks);
    end
  end

  wm_slice_t oldest;

  assign window_oldest_id = u_window.oldest_id_q;
  assign oldest.slice_id = window_oldest_id;
  assign oldest.start = oldest_start_q;
  assign oldest.ticks = slice_ticks;
  assign oldest.link_mask = link_mask;

  // Keep the links outside the proof active and without times, so synthesis drops their logic
  logic [NumLinks-1:0] activity;
  logic [NumLinks-1:0] capture;
  link_mask_t pending;
  link_time_t [1:0] link_time;

  always_comb begin
    activity = '1;
    activity[Links-1:0] = env_activity[Links-1:0];
    capture = '1;
    capture[Links-1:0] = env_capture[Links-1:0];
    pending = '0;
    pending[Links-1:0] = env_pending[Links-1:0];
    link_time = env_time;
    for (int lane = 0; lane < 2; lane++) begin
      link_time[lane].link = link_t'(env_time[lane].link[1:0]);
    end
  end

  // Devices under proof
  logic wm_st_close_valid;
  slice_id_t wm_st_close_id;
  link_mask_t wm_st_dead_mask;

  bw_watermark u_watermark (
      .clk                (clk),
      .rst_n              (rst_n),
      .rtr_wm_valid       (env_time_valid),
      .rtr_wm_time        (link_time),
      .rtr_wm_pending     (pending),
      .rx_wm_activity     (activity),
      .rx_wm_capture      (capture),
      .rx_wm_age          (env_age),
      .cfg_wm_link_timeout(32'(Timeout)),
      .st_wm_run_start    (second_q),
      .st_wm_running      (running_q),
      .st_wm_oldest_valid (window_unclosed),
      .st_wm_oldest       (oldest),
      .wm_st_close_valid  (wm_st_close_valid),
      .wm_st_close_id     (wm_st_close_id),
      .wm_st_dead_mask    (wm_st_dead_mask),
      .wm_cfg_dead_mask   (),
      .wm_adm_passed      (),
      .wm_mon_timeout     ()
  );

  // The router takes every open and close token in the cycle after it is offered
  bw_slice_table_window u_window (
      .clk                     (clk),
      .rst_n                   (unit_rst_n),
      .st_window_first_id      (first_id),
      .st_window_start         (second_q),
      .st_window_running       (running_q),
      .st_window_stopping      (1'b0),
      .st_window_open          (open_fire),
      .st_window_open_take     (window_open_valid),
      .st_window_next_slot     (next_id_q[SlotW-1:0]),
      .st_window_next_id       (next_id_q),
      .st_window_next_start    (next_start_q),
      .st_window_next_ticks    (slice_ticks),
      .st_window_next_mask     (link_mask),
      .st_window_next_ready    (1'b1),
      .st_window_next_load     (1'b0),
      .st_window_open_truncated(1'b0),
      .st_window_next_depth_d  (depth_t'(Depth)),
      .rtr_st_beyond           (env_beyond),
      .rtr_st_beyond_tag       (env_beyond_tag),
      .wm_st_close_valid       (wm_st_close_valid),
      .wm_st_close_id          (wm_st_close_id),
      .adm_st_force            (env_force),
      .st_window_drainable     (env_drainable),
      .rtr_st_close_ready      (1'b1),
      .window_st_open_valid    (window_open_valid),
      .window_st_open          (),
      .window_st_close_valid   (window_close_valid),
      .window_st_close_slot    (),
      .window_st_tag           (),
      .window_st_unclosed      (window_unclosed),
      .window_st_oldest_valid  (),
      .window_st_oldest_next_id(),
      .window_st_oldest_slot   (),
      .window_st_open_count    (window_open_count),
      .window_st_full          (),
      .window_st_close_fire    (window_close_fire),
      .window_st_close_take    (),
      .window_st_close_by_stop (),
      .window_st_close_by_depth(),
      .window_st_close_by_force()
  );

  // Every link of the oldest slice has passed its end or timed out
  logic [Links-1:0] link_done;
  logic closable;

  always_comb begin
    for (int link = 0; link < Links; link++) begin
      logic passed;
      passed = seen_q[link] && latest_q[link] >= oldest_start_q &&
          latest_q[link] - oldest_start_q >= tick_time_t'(slice_ticks);
      link_done[link] = !link_mask[link] || passed || (link_t'(link) == silent_link && expired[link]);
    end
  end

  assign closable = running_q && window_unclosed && &link_done;

  // Count the cycles the oldest slice has waited since it became closable
  logic [7:0] waited_q;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      waited_q <= '0;
    end else if (!closable || window_close_fire) begin
      waited_q <= '0;
    end else if (waited_q != '1) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  // Tracker and window state that the bound rests on
  logic tracker_consistent;

  always_comb begin
    tracker_consistent = 1'b1;
    for (int link = 0; link < Links; link++) begin
      if (age_q[link] != u_watermark.age_q[link]) tracker_consistent = 1'b0;
      if (silence_q[link] != u_watermark.silence_q[link]) tracker_consistent = 1'b0;
      if (pending_clear_q[link] != u_watermark.pending_clear_q[link]) tracker_consistent = 1'b0;
      if (seen_q[link] != u_watermark.link_seen[link]) tracker_consistent = 1'b0;
      if (seen_q[link] && latest_q[link] != u_watermark.link_time[link]) begin
        tracker_consistent = 1'b0;
      end
      if (link_t'(link) != silent_link && u_watermark.dead_q[link]) tracker_consistent = 1'b0;
    end
    if ((u_watermark.dead_q >> Links) != '0) tracker_consistent = 1'b0;
    if (u_watermark.time_start_q != {(NumLinks / 6){third_q}}) begin
      tracker_consistent = 1'b0;
    end
    if (u_watermark.count_start_q != {(NumLinks / 6){third_q}}) begin
      tracker_consistent = 1'b0;
    end
    if (u_watermark.u_reset_stage.stage_q != u_reset_stage.stage_q) tracker_consistent = 1'b0;
    if (32'(window_open_count) != 32'(next_id_q - window_oldest_id) + 32'(window_close_valid)) begin
      tracker_consistent = 1'b0;
    end
    if (32'(next_id_q - window_oldest_id) > Depth) tracker_consistent = 1'b0;
    if (window_unclosed != (window_oldest_id != next_id_q)) tracker_consistent = 1'b0;
    if (!running_q && (window_unclosed || window_open_valid)) tracker_consistent = 1'b0;
  end

  // Properties
  always_comb begin
    if (unit_rst_n) begin
      a_tracker_consistent : assert (tracker_consistent);
      a_closed_in_time : assert (32'(waited_q) < CloseBound);
      c_longest_wait : cover (32'(waited_q) == CloseBound - 1);
    end
  end

endmodule
