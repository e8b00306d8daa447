// Slice table triggered hold, lookups and views

module bw_slice_table_events
  import bw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot contents
    input tick_time_t slot_start[NumSlots],
    input epoch_t slot_epoch[NumSlots],
    input cfg_set_t slot_set[NumSlots],
    input link_mask_t slot_chain_mask[NumSlots],
    input link_mask_t slot_dead_mask[NumSlots],
    input rec_flags_t slot_flags[NumSlots],
    input slot_mask_t slot_complete,
    input slot_mask_t slot_busy,

    // Window pointers and sets
    input logic st_started,
    input logic st_running,
    input slice_id_t st_next_id,
    input slice_id_t st_keep_id,
    input slot_mask_t st_keep_onehot,
    input mode_e st_cur_mode,
    input logic st_armed,
    input mode_e st_armed_mode,

    // Opens and accepted arms, which may raise the largest before of held slices
    input logic st_open_fire,
    input slot_t st_open_slot,
    input mode_e st_open_mode,
    input trigger_ticks_t st_open_before,
    input logic st_arm_accept,
    input mode_e st_arm_mode,
    input trigger_ticks_t st_arm_before,

    // Triggered hold of next release
    input logic st_rel_load,
    input tick_time_t trig_st_floor,
    output logic ev_st_hold_done,

    // Matcher lookup
    input  slice_id_t  trig_st_look_id,
    output trig_look_t st_trig_look,

    // Lane views
    input slot_t [NumUplinks-1:0] fmt_st_view_slot,
    output slot_view_t [NumUplinks-1:0] st_fmt_view,

    // Configuration guard
    output logic st_cfg_trig_busy
);

  localparam int unsigned LowW = 16;
  localparam int unsigned HighW = TimeW - LowW;
  localparam int unsigned HoldStages = 4;

  trigger_ticks_t before_max_q[NumSlots];
  trigger_ticks_t open_before;
  trigger_ticks_t arm_before;
  trigger_ticks_t raise_before;
  logic open_triggered;
  logic arm_triggered;
  logic open_wins;
  logic raise_valid;
  logic raise_valid_q;
  trigger_ticks_t raise_before_q;
  logic open_fire_q;
  slot_t open_slot_q;
  trigger_ticks_t open_before_q;

  tick_time_t hold_start;
  slice_ticks_t hold_ticks;
  trigger_ticks_t hold_before;
  logic [HoldStages-1:0] hold_valid_q;
  tick_time_t hold_start_p0;
  slice_ticks_t hold_ticks_p0;
  trigger_ticks_t hold_before_p0;
  logic [LowW:0] hold_low_p1;
  logic [HighW-1:0] hold_high_p1;
  logic [HighW-1:0] hold_high_inc_p1;
  (* keep *) logic [LowW-1:0] hold_middle_inc;
  (* keep *) logic [HighW-LowW-1:0] hold_top_inc;
  logic [HighW-1:0] hold_high_inc;
  tick_time_t hold_need_p2;
  logic hold_floor_reached;
  logic hold_done_p3;

  slice_id_t look_next_distance;
  slice_id_t look_keep_distance;
  slot_t look_slot;
  slot_mask_t slot_triggered;
  logic busy_d;

  // Raise the largest before of every held slice when a triggered set opens or arms. The two
  // befores are compared straight from their flops, so the open and the arm decisions only
  // select.
  assign open_triggered = st_open_fire && (st_open_mode == MODE_TRIGGERED);
  assign arm_triggered = st_arm_accept && (st_arm_mode == MODE_TRIGGERED);
  assign open_before = open_triggered ? st_open_before : '0;
  assign arm_before = arm_triggered ? st_arm_before : '0;
  assign open_wins = open_triggered && (!arm_triggered || (st_open_before > st_arm_before));
  assign raise_before = open_wins ? open_before : arm_before;
  assign raise_valid = st_open_fire || st_arm_accept;

  // Apply each raise a cycle later, so the open decision does not reach 32 compares. The hold
  // below waits for both cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raise_valid_q <= 1'b0;
      raise_before_q <= '0;
      open_fire_q <= 1'b0;
      open_slot_q <= '0;
      open_before_q <= '0;
    end else begin
      raise_valid_q <= raise_valid;
      raise_before_q <= raise_before;
      open_fire_q <= st_open_fire;
      open_slot_q <= st_open_slot;
      open_before_q <= open_before;
    end
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_before
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        before_max_q[slot] <= '0;
      end else if (open_fire_q && (open_slot_q == SlotW'(slot))) begin
        before_max_q[slot] <= open_before_q;
      end else if (raise_valid_q && (raise_before_q > before_max_q[slot])) begin
        before_max_q[slot] <= raise_before_q;
      end
    end
  end

  // Select the next slice to release, form its end plus largest before, then compare with the
  // floor. Restart on every raise and release, so no stale sum frees a slice.
  always_comb begin
    hold_start  = '0;
    hold_ticks  = '0;
    hold_before = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (st_keep_onehot[slot]) begin
        hold_start  = hold_start | slot_start[slot];
        hold_ticks  = hold_ticks | slot_set[slot].slice_ticks;
        hold_before = hold_before | before_max_q[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
    end else if (raise_valid || raise_valid_q || st_rel_load) begin
      hold_valid_q <= '0;
    end else begin
      hold_valid_q <= {hold_valid_q[HoldStages-2:0], 1'b1};
    end
  end

  // Increment the high bits of the start in two parts, the upper one chosen by the carry of the
  // lower. The parts are kept, or synthesis builds the increment as a 32-bit ripple.
  assign hold_middle_inc = hold_start_p0[LowW+:LowW] + 1'b1;
  assign hold_top_inc = hold_start_p0[TimeW-1:2*LowW] + 1'b1;
  assign hold_high_inc = {
    (&hold_start_p0[LowW+:LowW]) ? hold_top_inc : hold_start_p0[TimeW-1:2*LowW], hold_middle_inc
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_start_p0 <= '0;
      hold_ticks_p0 <= '0;
      hold_before_p0 <= '0;
      hold_low_p1 <= '0;
      hold_high_p1 <= '0;
      hold_high_inc_p1 <= '0;
      hold_need_p2 <= '0;
      hold_done_p3 <= 1'b0;
    end else begin
      hold_start_p0 <= hold_start;
      hold_ticks_p0 <= hold_ticks;
      hold_before_p0 <= hold_before;
      hold_low_p1 <= {1'b0, hold_start_p0[LowW-1:0]} + (LowW + 1)'(hold_ticks_p0) +
          (LowW + 1)'(hold_before_p0);
      hold_high_p1 <= hold_start_p0[TimeW-1:LowW];
      hold_high_inc_p1 <= hold_high_inc;
      hold_need_p2 <= {hold_low_p1[LowW] ? hold_high_inc_p1 : hold_high_p1, hold_low_p1[LowW-1:0]};
      hold_done_p3 <= hold_floor_reached;
    end
  end

  // Compare the floor with the need in 16-bit parts, because synthesis builds each part as a
  // ripple
  assign hold_floor_reached = (trig_st_floor[TimeW-1:2*LowW] > hold_need_p2[TimeW-1:2*LowW]) ||
      ((trig_st_floor[TimeW-1:2*LowW] == hold_need_p2[TimeW-1:2*LowW]) &&
       ((trig_st_floor[2*LowW-1:LowW] > hold_need_p2[2*LowW-1:LowW]) ||
        ((trig_st_floor[2*LowW-1:LowW] == hold_need_p2[2*LowW-1:LowW]) &&
         (trig_st_floor[LowW-1:0] >= hold_need_p2[LowW-1:0]))));

  assign ev_st_hold_done = hold_valid_q[HoldStages-1] && hold_done_p3 && !raise_valid &&
      !raise_valid_q;

  // Answer the matcher's lookup
  assign look_next_distance = trig_st_look_id - st_next_id;
  assign look_keep_distance = trig_st_look_id - st_keep_id;
  assign look_slot = trig_st_look_id[SlotW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_trig_look <= '0;
    end else begin
      st_trig_look.opened <= st_started && look_next_distance[SliceIdW-1];
      st_trig_look.kept <= !look_keep_distance[SliceIdW-1];
      st_trig_look.complete <= slot_complete[look_slot];
      st_trig_look.start <= slot_start[look_slot];
      st_trig_look.epoch <= slot_epoch[look_slot];
      st_trig_look.set <= slot_set[look_slot];
      st_trig_look.chain_mask <= slot_chain_mask[look_slot];
      st_trig_look.dead_mask <= slot_dead_mask[look_slot];
      st_trig_look.flags <= slot_flags[look_slot];
    end
  end

  // Answer each lane's view
  for (genvar lane = 0; lane < NumUplinks; lane++) begin : g_view
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        st_fmt_view[lane] <= '0;
      end else begin
        st_fmt_view[lane].start <= slot_start[fmt_st_view_slot[lane]];
        st_fmt_view[lane].ticks <= slot_set[fmt_st_view_slot[lane]].slice_ticks;
        st_fmt_view[lane].chain_mask <= slot_chain_mask[fmt_st_view_slot[lane]];
        st_fmt_view[lane].mode <= slot_set[fmt_st_view_slot[lane]].mode;
      end
    end
  end

  // Busy while a triggered slice is in the table or a triggered set is current or armed
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_triggered
    assign slot_triggered[slot] = slot_busy[slot] && (slot_set[slot].mode == MODE_TRIGGERED);
  end

  assign busy_d = (slot_triggered != '0) || (st_armed && (st_armed_mode == MODE_TRIGGERED)) ||
      (st_running && (st_cur_mode == MODE_TRIGGERED));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_cfg_trig_busy <= 1'b0;
    end else begin
      st_cfg_trig_busy <= busy_d;
    end
  end

endmodule
