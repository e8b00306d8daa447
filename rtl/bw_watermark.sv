// Watermark tracker

module bw_watermark
  import bw_pkg::*;
(

    input logic clk,
    input logic rst_n,

    // Link times from the router, after the arbiter
    input logic [1:0] rtr_wm_valid,
    input link_time_t [1:0] rtr_wm_time,

    // Receiver activity and the timeout register
    input logic [NumLinks-1:0] rx_wm_activity,
    input logic [31:0] cfg_wm_link_timeout,

    // Run and oldest open slice from the slice table
    input logic st_wm_run_start,
    input logic st_wm_running,
    input logic st_wm_oldest_valid,
    input wm_slice_t st_wm_oldest,

    // Close result, tagged with the slice it was computed for
    output logic wm_st_close_valid,
    output slice_id_t wm_st_close_id,
    output link_mask_t wm_st_dead_mask,

    // Liveness for registers, admission and the monitor
    output link_mask_t wm_cfg_dead_mask,
    output link_mask_t wm_adm_passed,
    output logic [NumLinks-1:0] wm_mon_timeout
);

  localparam int unsigned IdleW = 32;
  localparam int unsigned GroupSize = 6;
  localparam int unsigned Groups = NumLinks / GroupSize;

  // Oldest open slice, the base of every offset
  logic oldest_valid_q;
  wm_slice_t oldest_q;
  logic oldest_closed;

  // Link times
  tick_time_t [NumLinks-1:0] link_time_q;
  logic [NumLinks-1:0] link_seen_q;
  logic [NumLinks-1:0] link_load;
  tick_time_t [NumLinks-1:0] link_new_time;

  // Offset stage
  logic valid_s1;
  slice_id_t id_s1;
  slice_ticks_t ticks_s1;
  link_mask_t mask_s1;
  link_mask_t seen_s1;
  link_mask_t before_s1;
  link_mask_t beyond_s1;
  offset_t [NumLinks-1:0] offset_s1;

  // Passed stage
  logic valid_s2;
  slice_id_t id_s2;
  link_mask_t passed_s2;
  link_mask_t ready_s2;
  link_mask_t live_s2;
  link_mask_t passed_d;

  // Reduce stages
  logic valid_s3;
  slice_id_t id_s3;
  logic [Groups-1:0] all_ready_s3;
  logic [Groups-1:0] any_live_s3;
  logic close_valid_s4;
  slice_id_t close_id_s4;

  // Liveness
  logic [IdleW-1:0] idle_q[NumLinks];
  link_mask_t dead_q;
  link_mask_t dead_set;
  link_mask_t resumed_q;
  link_mask_t readmit;
  link_mask_t timeout_q;

  // Register the oldest open slice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_valid_q <= 1'b0;
      oldest_q <= '0;
    end else begin
      oldest_valid_q <= st_wm_oldest_valid && !st_wm_run_start;
      if (st_wm_oldest_valid) begin
        oldest_q <= st_wm_oldest;
      end
    end
  end

  // The oldest slice closed when its ID leaves the table's oldest entry
  assign oldest_closed = oldest_valid_q &&
      (!st_wm_oldest_valid || st_wm_oldest.slice_id != oldest_q.slice_id);

  // Keep the latest time of each link. Two lanes never carry the same link.
  for (genvar link = 0; link < NumLinks; link++) begin : g_time
    logic lane0_hit;
    logic lane1_hit;
    logic lane0_later;
    logic lane1_later;

    assign lane0_hit = rtr_wm_valid[0] && rtr_wm_time[0].link == LinkW'(link);
    assign lane1_hit = rtr_wm_valid[1] && rtr_wm_time[1].link == LinkW'(link);
    assign link_new_time[link] = lane0_hit ? rtr_wm_time[0].tick_time : rtr_wm_time[1].tick_time;

    // A lock loss can send a link back in time, so an earlier item is ignored. Both lanes are
    // compared, so the lane choice does not sit in front of the 48-bit compare.
    assign lane0_later = !link_seen_q[link] || rtr_wm_time[0].tick_time >= link_time_q[link];
    assign lane1_later = !link_seen_q[link] || rtr_wm_time[1].tick_time >= link_time_q[link];
    assign link_load[link] = (lane0_hit && lane0_later) || (lane1_hit && lane1_later);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        link_seen_q[link] <= 1'b0;
        link_time_q[link] <= '0;
      end else if (st_wm_run_start) begin
        link_seen_q[link] <= 1'b0;
      end else if (link_load[link]) begin
        link_seen_q[link] <= 1'b1;
        link_time_q[link] <= link_new_time[link];
      end
    end
  end

  // Rebase every link time on the oldest start. The times are kept whole and rebased every
  // cycle, so an update that lands after a base move is measured against the new base.
  for (genvar link = 0; link < NumLinks; link++) begin : g_offset
    logic [TimeW:0] from_base;

    assign from_base = {1'b0, link_time_q[link]} - {1'b0, oldest_q.start};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seen_s1[link] <= 1'b0;
        before_s1[link] <= 1'b0;
        beyond_s1[link] <= 1'b0;
        offset_s1[link] <= '0;
      end else begin
        seen_s1[link] <= link_seen_q[link] && !st_wm_run_start;
        before_s1[link] <= from_base[TimeW];
        beyond_s1[link] <= |from_base[TimeW-1:OffsetW];
        offset_s1[link] <= from_base[OffsetW-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      id_s1 <= '0;
      ticks_s1 <= '0;
      mask_s1 <= '0;
    end else begin
      valid_s1 <= oldest_valid_q && !st_wm_run_start;
      id_s1 <= oldest_q.slice_id;
      ticks_s1 <= oldest_q.ticks;
      mask_s1 <= oldest_q.link_mask;
    end
  end

  // Compare each offset with the slice end, which is the slice length from the base
  for (genvar link = 0; link < NumLinks; link++) begin : g_passed
    assign passed_d[link] = valid_s1 && seen_s1[link] && !before_s1[link] &&
        (beyond_s1[link] || offset_s1[link] >= OffsetW'(ticks_s1));
  end

  // Dead links leave the minimum as soon as they are declared dead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      id_s2 <= '0;
      passed_s2 <= '0;
      ready_s2 <= '0;
      live_s2 <= '0;
    end else begin
      valid_s2 <= valid_s1 && !st_wm_run_start;
      id_s2 <= id_s1;
      passed_s2 <= passed_d;
      ready_s2 <= passed_d | ~(mask_s1 & ~dead_q);
      live_s2 <= mask_s1 & ~dead_q;
    end
  end

  // Reduce in groups, then across the groups
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      id_s3 <= '0;
      all_ready_s3 <= '0;
      any_live_s3 <= '0;
    end else begin
      valid_s3 <= valid_s2 && !st_wm_run_start;
      id_s3 <= id_s2;
      for (int group = 0; group < Groups; group++) begin
        all_ready_s3[group] <= &ready_s2[group*GroupSize+:GroupSize];
        any_live_s3[group] <= |live_s2[group*GroupSize+:GroupSize];
      end
    end
  end

  // A slice with no live link is left to the other close reasons
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_s4 <= 1'b0;
      close_id_s4 <= '0;
    end else begin
      close_valid_s4 <= valid_s3 && !st_wm_run_start && (&all_ready_s3) && (|any_live_s3);
      close_id_s4 <= id_s3;
    end
  end

  // Count cycles since each receiver's last PHY word
  for (genvar link = 0; link < NumLinks; link++) begin : g_idle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        idle_q[link] <= '0;
      end else if (st_wm_run_start || rx_wm_activity[link]) begin
        idle_q[link] <= '0;
      end else if (idle_q[link] != '1) begin
        idle_q[link] <= idle_q[link] + 1'b1;
      end
    end

    assign dead_set[link] = st_wm_running && !dead_q[link] && idle_q[link] >= cfg_wm_link_timeout;
  end

  // Readmit a dead link that has sent a word when the oldest slice closes
  assign readmit = oldest_closed ? (dead_q & resumed_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dead_q <= '0;
      resumed_q <= '0;
      timeout_q <= '0;
    end else if (st_wm_run_start) begin
      dead_q <= '0;
      resumed_q <= '0;
      timeout_q <= '0;
    end else begin
      dead_q <= (dead_q | dead_set) & ~readmit;
      resumed_q <= ((dead_q | dead_set) & (resumed_q | rx_wm_activity)) & ~readmit;
      timeout_q <= dead_set;
    end
  end

  // Outputs
  assign wm_st_close_valid = close_valid_s4;
  assign wm_st_close_id = close_id_s4;
  assign wm_st_dead_mask = dead_q;
  assign wm_cfg_dead_mask = dead_q;
  assign wm_adm_passed = passed_s2;
  assign wm_mon_timeout = timeout_q;

endmodule
