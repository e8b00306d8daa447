// Hit router armed commit start

module bw_hit_router_target
  import bw_pkg::*;
  import bw_hit_router_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Commit arms seen on their way to the slice table, and the armed mask
    input logic cfg_st_arm_valid,
    input slice_id_t cfg_st_arm_target,
    input policy_e cfg_st_arm_policy,
    input logic st_cfg_arm_done,
    input logic st_cfg_arm_accepted,
    input link_mask_t rtr_target_armed_mask,

    // Newest slice opened
    input logic rtr_target_newest_valid,
    input slice_id_t rtr_target_newest_id,
    input slice_ticks_t rtr_target_newest_ticks,
    input tick_time_t rtr_target_window_end,

    // Start of the armed commit's target slice once known, and before that the start of the
    // slice the search has reached, which no earlier slice can be the target's
    output logic target_rtr_armed,
    output logic target_rtr_known,
    output logic target_rtr_bound_valid,
    output logic target_rtr_changing,
    output logic target_rtr_armed_hold,
    output tick_time_t [CursorCopies-1:0] target_rtr_start,
    output tick_time_t [CursorCopies-1:0] target_rtr_cursor_start
);

  localparam int unsigned TimeHighW = TimeW - SliceTicksW;
  localparam int unsigned StartPartW = 12;
  localparam int unsigned StartParts = (TimeHighW + StartPartW - 1) / StartPartW;
  localparam int unsigned IdHalfW = SliceIdW / 2;

  slice_id_t request_target_q;
  logic request_hold_q;
  slice_id_t target_id_q;
  logic armed_hold_q;
  logic armed;
  logic known_q;
  logic cursor_valid_q;
  logic [IdHalfW-1:0] cursor_id_low_q;
  logic cursor_id_carry_q;
  logic [IdHalfW-1:0] cursor_id_high_q;
  logic [IdHalfW-1:0] cursor_id_high_inc_q;
  logic [IdHalfW-1:0] cursor_id_high;
  slice_id_t cursor_id;
  logic [IdHalfW:0] load_id_low_sum;
  logic [IdHalfW:0] step_id_low_sum;
  tick_time_t cursor_start_q;
  slice_ticks_t cursor_ticks_q;
  tick_time_t [CursorCopies-1:0] target_start_q;
  logic arm_taken;
  logic cursor_load;
  logic cursor_step;
  logic cursor_done;
  logic phase_q;
  logic match_q;
  logic [SliceTicksW:0] next_low_q;
  logic [TimeHighW-1:0] next_high_q;
  logic [TimeHighW-1:0] next_high_inc_q;
  logic [StartParts-2:0] next_high_ones_q;
  logic [StartParts-1:0] next_high_carry;
  logic [TimeHighW-1:0] next_high;
  tick_time_t next_start;

  // Keep the target and policy of the request, which the slice table answers two cycles later.
  // Validation takes several cycles, so a second request never arrives before the answer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_target_q <= '0;
      request_hold_q <= 1'b0;
    end else if (cfg_st_arm_valid) begin
      request_target_q <= cfg_st_arm_target;
      request_hold_q <= cfg_st_arm_policy == POLICY_HOLD;
    end
  end

  assign arm_taken = st_cfg_arm_done && st_cfg_arm_accepted;
  assign armed = rtr_target_armed_mask != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_id_q <= '0;
      armed_hold_q <= 1'b0;
    end else if (arm_taken) begin
      target_id_q <= request_target_q;
      armed_hold_q <= request_hold_q;
    end
  end

  // Step from the slice after the newest one opened to the target, one slice every two cycles,
  // because the compare and the add of one cycle are used in the next. Every slice before the
  // target has the newest slice's length, because only one commit is armed.
  assign cursor_load = armed && !known_q && !cursor_valid_q && rtr_target_newest_valid;
  assign cursor_done = armed && !known_q && cursor_valid_q && phase_q && match_q;
  assign cursor_step = armed && !known_q && cursor_valid_q && phase_q && !match_q;

  // Keep the cursor ID as a low half and both values of the high half, with the carry that
  // picks one. The load adds one to an input and the step to the cursor, and neither add
  // crosses the halves.
  assign cursor_id_high = cursor_id_carry_q ? cursor_id_high_inc_q : cursor_id_high_q;
  assign cursor_id = {cursor_id_high, cursor_id_low_q};
  assign load_id_low_sum = {1'b0, rtr_target_newest_id[IdHalfW-1:0]} + 1'b1;
  assign step_id_low_sum = {1'b0, cursor_id_low_q} + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_valid_q <= 1'b0;
      known_q <= 1'b0;
      phase_q <= 1'b0;
    end else if (arm_taken || !armed) begin
      cursor_valid_q <= 1'b0;
      known_q <= 1'b0;
      phase_q <= 1'b0;
    end else begin
      if (cursor_load) begin
        cursor_valid_q <= 1'b1;
      end
      if (cursor_done) begin
        known_q <= 1'b1;
      end
      phase_q <= cursor_valid_q && !phase_q;
    end
  end

  always_ff @(posedge clk) begin
    match_q <= cursor_id == target_id_q;
  end

  // Add the slice length to the low part and step each upper part by one, in the cycle before
  // the step. The step then joins the parts by the carries alone.
  always_ff @(posedge clk) begin
    next_low_q <= {1'b0, cursor_start_q[SliceTicksW-1:0]} + {1'b0, cursor_ticks_q};
    next_high_q <= cursor_start_q[TimeW-1:SliceTicksW];
  end

  for (genvar part = 0; part < StartParts; part++) begin : g_start_part
    localparam int unsigned Low = part * StartPartW;
    localparam int unsigned Width = Low + StartPartW < TimeHighW ? StartPartW : TimeHighW - Low;
    localparam int unsigned High = Low + Width - 1;

    always_ff @(posedge clk) begin
      next_high_inc_q[High:Low] <= cursor_start_q[SliceTicksW+High:SliceTicksW+Low] + 1'b1;
    end

    // Carry into the next part where this one is all ones
    if (part + 1 < StartParts) begin : g_carry
      always_ff @(posedge clk) begin
        next_high_ones_q[part] <= &cursor_start_q[SliceTicksW+High:SliceTicksW+Low];
      end

      assign next_high_carry[part+1] = next_high_carry[part] && next_high_ones_q[part];
    end
    assign next_high[High:Low] = next_high_carry[part] ? next_high_inc_q[High:Low] :
        next_high_q[High:Low];
  end

  assign next_high_carry[0] = next_low_q[SliceTicksW];
  assign next_start = {next_high, next_low_q[SliceTicksW-1:0]};

  always_ff @(posedge clk) begin
    if (cursor_load) begin
      cursor_id_low_q <= load_id_low_sum[IdHalfW-1:0];
      cursor_id_carry_q <= load_id_low_sum[IdHalfW];
      cursor_id_high_q <= rtr_target_newest_id[SliceIdW-1:IdHalfW];
      cursor_id_high_inc_q <= rtr_target_newest_id[SliceIdW-1:IdHalfW] + 1'b1;
      cursor_start_q <= rtr_target_window_end;
      cursor_ticks_q <= rtr_target_newest_ticks;
    end else if (cursor_step) begin
      cursor_id_low_q <= step_id_low_sum[IdHalfW-1:0];
      cursor_id_carry_q <= step_id_low_sum[IdHalfW];
      cursor_id_high_q <= cursor_id_high;
      cursor_id_high_inc_q <= cursor_id_high + 1'b1;
      cursor_start_q <= next_start;
    end
  end

  // Keep a copy of the start for each group of heads. The 24 head compares would otherwise load
  // every bit of the start, and the copies are kept so that synthesis does not join them.
  for (genvar copy = 0; copy < CursorCopies; copy++) begin : g_cursor_copy
    (* keep *) tick_time_t start_q;

    always_ff @(posedge clk) begin
      if (cursor_load) begin
        start_q <= rtr_target_window_end;
      end else if (cursor_step) begin
        start_q <= next_start;
      end
    end

    assign target_rtr_cursor_start[copy] = start_q;
  end

  // Keep a copy of the target start for each group of heads, for the same reason
  for (genvar copy = 0; copy < CursorCopies; copy++) begin : g_target_copy
    (* keep *) tick_time_t start_q;

    always_ff @(posedge clk) begin
      if (cursor_done) begin
        start_q <= cursor_start_q;
      end
    end

    assign target_start_q[copy] = start_q;
  end

  assign target_rtr_armed = armed;
  assign target_rtr_known = known_q;
  assign target_rtr_bound_valid = known_q || cursor_valid_q;
  assign target_rtr_changing = cursor_done || arm_taken;
  assign target_rtr_armed_hold = armed && armed_hold_q;
  assign target_rtr_start = target_start_q;

endmodule
