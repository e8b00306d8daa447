// Hit router window copy

module bw_hit_router_window
  import bw_pkg::*;
  import bw_hit_router_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slice opens
    input logic rtr_window_alive,
    input logic st_rtr_open_valid,
    output logic rtr_st_open_ready,
    input win_open_t st_rtr_open,
    input logic rtr_window_run_rise,
    input tick_time_t st_rtr_run_start_time,

    // Close token leaving the outcome stage
    input logic rtr_window_close_apply,

    // Window state
    output logic window_rtr_open_fire,
    output logic window_rtr_open_pending,
    output logic window_rtr_open_truncated,
    output logic window_rtr_update,
    output window_slice_t [MaxDepth-1:0] window_rtr_slices,
    output window_count_t window_rtr_count,
    output tick_time_t window_rtr_base,
    output tick_time_t window_rtr_end,
    output link_mask_t window_rtr_union,
    output link_mask_t window_rtr_union_next,
    output offset_t [MaxDepth-1:0] window_rtr_start_offset,
    output logic [MaxDepth-1:0] window_rtr_start_valid,

    // Newest slice opened, for the start of an armed commit's target
    output logic window_rtr_newest_valid,
    output slice_id_t window_rtr_newest_id,
    output slice_ticks_t window_rtr_newest_ticks
);

  logic open_fire;
  logic open_pending_q;
  (* keep *) logic open_pending_port_q;
  window_slice_t open_q;
  logic [OffsetW:0] open_end_low_q;
  logic open_middle_ones_q;
  logic [OffsetW-1:0] open_middle_inc_q;
  logic [TimeW-2*OffsetW-1:0] open_high_inc_q;
  tick_time_t open_end;
  slice_id_t open_id_q;
  slice_id_t newest_id_q;
  logic newest_valid_q;
  slice_ticks_t newest_ticks_q;

  window_slice_t [MaxDepth-1:0] window_q;
  window_slice_t [MaxDepth-1:0] window_d;
  window_count_t count_q;
  window_count_t count_d;
  logic [MaxDepth-1:0] slice_valid_q;
  logic [MaxDepth-1:0] slice_valid_d;
  logic [MaxDepth-1:0] start_valid_q;
  logic [MaxDepth-1:0] insert_at;
  tick_time_t base_q;
  tick_time_t base_d;
  logic base_from_second;
  logic base_from_first;
  logic base_from_open;
  tick_time_t end_q;
  tick_time_t end_d;
  link_mask_t union_q;
  link_mask_t union_d;
  link_mask_t union_rest;
  offset_t [MaxDepth-1:0] start_offset_q;
  logic update;

  // Accept opens with room
  assign rtr_st_open_ready = rtr_window_alive && !open_pending_q &&
      count_q < WindowCountW'(MaxDepth);
  assign open_fire = st_rtr_open_valid && rtr_st_open_ready;

  // Register the pending open twice. The port copy drives only the arbiters and the heads, so
  // the loads of the window itself stay off their paths.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_pending_q <= 1'b0;
      open_pending_port_q <= 1'b0;
    end else begin
      open_pending_q <= open_fire;
      open_pending_port_q <= open_fire;
    end
  end

  // Register the open with the low part of its end and both values of each upper part. The carry
  // of the low part picks them in the next cycle, because a 48-bit add behind the open handshake
  // leaves too little of the cycle, and a 32-bit increment behind the flops too.
  always_ff @(posedge clk) begin
    if (open_fire) begin
      open_q.slot <= st_rtr_open.slot;
      open_q.start <= st_rtr_open.start;
      open_q.ticks <= st_rtr_open.ticks;
      open_q.link_mask <= st_rtr_open.link_mask;
      open_q.truncated <= st_rtr_open.truncated;
      open_end_low_q <= {1'b0, st_rtr_open.start[OffsetW-1:0]} + (OffsetW + 1)'(st_rtr_open.ticks);
      open_middle_ones_q <= &st_rtr_open.start[2*OffsetW-1:OffsetW];
      open_middle_inc_q <= st_rtr_open.start[2*OffsetW-1:OffsetW] + 1'b1;
      open_high_inc_q <= st_rtr_open.start[TimeW-1:2*OffsetW] + 1'b1;
      open_id_q <= st_rtr_open.slice_id;
    end
  end

  // Find the first free entry from the valid bits, which fill from entry 0
  always_comb begin
    for (int index = 0; index < MaxDepth; index++) begin
      insert_at[index] = !slice_valid_q[index] && (index == 0 || slice_valid_q[index-1]);
    end
  end

  // Shift out and insert slices
  always_comb begin
    for (int index = 0; index < MaxDepth; index++) begin
      if (rtr_window_close_apply) begin
        if (index == MaxDepth - 1) begin
          window_d[index] = '0;
          slice_valid_d[index] = 1'b0;
        end else begin
          window_d[index] = open_pending_q && insert_at[index+1] ? open_q : window_q[index+1];
          slice_valid_d[index] = slice_valid_q[index+1] || (open_pending_q && insert_at[index+1]);
        end
      end else begin
        window_d[index] = open_pending_q && insert_at[index] ? open_q : window_q[index];
        slice_valid_d[index] = slice_valid_q[index] || (open_pending_q && insert_at[index]);
      end
    end
  end

  // Form the mask union
  always_comb begin
    union_rest = '0;
    for (int index = 1; index < MaxDepth; index++) begin
      if (slice_valid_q[index]) begin
        union_rest = union_rest | window_q[index].link_mask;
      end
    end
  end

  assign union_d = (rtr_window_close_apply ? union_rest : union_q) |
      (open_pending_q ? open_q.link_mask : '0);
  assign count_d = count_q - WindowCountW'(rtr_window_close_apply) + WindowCountW'(open_pending_q);

  assign open_end = {
    open_end_low_q[OffsetW] && open_middle_ones_q ? open_high_inc_q :
        open_q.start[TimeW-1:2*OffsetW],
    open_end_low_q[OffsetW] ? open_middle_inc_q : open_q.start[2*OffsetW-1:OffsetW],
    open_end_low_q[OffsetW-1:0]
  };

  always_comb begin
    end_d = end_q;
    if (open_pending_q) begin
      end_d = open_end;
    end else if (rtr_window_run_rise && count_q == '0) begin
      end_d = st_rtr_run_start_time;
    end
  end

  // Pick the next base from the registers, with selects formed from the valid bits alone rather
  // than behind the shift of the entries. The oldest entry after the update is the second
  // at a close and the first otherwise, and an open lands there when that entry is free.
  assign base_from_second = rtr_window_close_apply && slice_valid_q[1];
  assign base_from_first = !rtr_window_close_apply && slice_valid_q[0];
  assign base_from_open = open_pending_q && (rtr_window_close_apply ?
      !slice_valid_q[1] && slice_valid_q[0] : !slice_valid_q[0]);

  always_comb begin
    if (base_from_second) begin
      base_d = window_q[1].start;
    end else if (base_from_first) begin
      base_d = window_q[0].start;
    end else if (base_from_open) begin
      base_d = open_q.start;
    end else begin
      base_d = end_d;
    end
  end

  assign update = rtr_window_close_apply || open_pending_q ||
      (rtr_window_run_rise && count_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
      count_q <= '0;
      end_q <= '0;
      base_q <= '0;
      slice_valid_q <= '0;
      union_q <= '0;
    end else if (update) begin
      window_q <= window_d;
      count_q <= count_d;
      end_q <= end_d;
      base_q <= base_d;
      slice_valid_q <= slice_valid_d;
      union_q <= union_d;
    end
  end

  // Keep the newest slice's ID and length. They stay valid while the window is empty, because
  // the window end is then still the end of that slice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_valid_q <= 1'b0;
    end else if (open_pending_q) begin
      newest_valid_q <= 1'b1;
    end else if (rtr_window_run_rise) begin
      newest_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_id_q <= '0;
      newest_ticks_q <= '0;
    end else if (open_pending_q) begin
      newest_id_q <= open_id_q;
      newest_ticks_q <= open_q.ticks;
    end
  end

  // Form slice starts as offsets from the base, one cycle behind the window. The classify stage
  // reads them one cycle after the subtract stage read the base, so the two always agree. Only
  // the low 16 bits are needed because a start lies at most 61,440 ticks past the base.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_offset_q <= '0;
    end else begin
      for (int index = 0; index < MaxDepth; index++) begin
        start_offset_q[index] <= window_q[index].start[OffsetW-1:0] - base_q[OffsetW-1:0];
      end
    end
  end

  // Delay the valid bits with the offsets, so a slice just opened is not selected against the
  // stale offset of its entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid_q <= '0;
    end else begin
      start_valid_q <= slice_valid_q;
    end
  end

  assign window_rtr_open_fire = open_fire;
  assign window_rtr_open_pending = open_pending_port_q;
  assign window_rtr_open_truncated = open_q.truncated;
  assign window_rtr_update = update;
  assign window_rtr_slices = window_q;
  assign window_rtr_count = count_q;
  assign window_rtr_base = base_q;
  assign window_rtr_end = end_q;
  assign window_rtr_union = union_q;
  assign window_rtr_union_next = update ? union_d : union_q;
  assign window_rtr_start_offset = start_offset_q;
  assign window_rtr_start_valid = start_valid_q;
  assign window_rtr_newest_valid = newest_valid_q;
  assign window_rtr_newest_id = newest_id_q;
  assign window_rtr_newest_ticks = newest_ticks_q;

endmodule
