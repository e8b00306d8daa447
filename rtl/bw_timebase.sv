// Local tick time

module bw_timebase
  import bw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Timing system stream
    input logic tim_valid,
    input logic tim_kind,
    input timestamp_t tim_timestamp,

    // Run start load
    input logic cfg_tbase_load,
    input tick_time_t cfg_tbase_time,

    // Local time
    output tick_time_t tbase_local_time,
    output logic tbase_tick,

    // Extended TRIGGER timestamps, three cycles after the message
    output logic tbase_trig_valid,
    output tick_time_t tbase_trig_time,
    output logic tbase_trig_negative
);

  logic local_rst_n;

  // Register the core reset inside the unit
  bw_reset_stage u_reset_stage (
      .clk(clk),
      .rst_n(rst_n),
      .rst_stage_n(local_rst_n)
  );

  localparam int unsigned PhaseW = $clog2(CyclesPerTick);
  localparam int unsigned HalfW = TimeW / 2;
  localparam logic TimKindTime = 1'b0;

  logic [PhaseW-1:0] phase_q;
  tick_time_t local_time_q;
  logic [HalfW:0] local_low_inc_q;
  logic [HalfW-1:0] local_high_inc_q;
  tick_time_t local_time_inc;
  logic tick_q;

  logic time_valid_s1;
  logic trig_valid_s1;
  timestamp_t time_stamp_s1;
  tick_time_t time_base_s1;

  logic time_valid_s2;
  logic trig_valid_s2;
  logic trig_valid_s3;
  tick_time_t trig_time_s3;
  logic trig_negative_s3;
  logic time_below_zero;
  logic [HalfW:0] time_low_sum_s2;
  logic [HalfW-1:0] time_high_s2;
  logic [HalfW-1:0] time_high_inc_s2;
  logic [HalfW-1:0] time_high_dec_s2;
  logic time_diff_negative_s2;

  timestamp_t time_difference;
  logic [HalfW-1:0] time_high_adjust;
  tick_time_t time_loaded;

  // Register the message first
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      time_valid_s1 <= 1'b0;
      trig_valid_s1 <= 1'b0;
    end else begin
      time_valid_s1 <= tim_valid && (tim_kind == TimKindTime) && !cfg_tbase_load;
      trig_valid_s1 <= tim_valid && (tim_kind != TimKindTime);
    end
  end

  always_ff @(posedge clk) begin
    if (tim_valid) begin
      time_stamp_s1 <= tim_timestamp;
      time_base_s1 <= local_time_q;
    end
  end

  // Add the difference
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      time_valid_s2 <= 1'b0;
      trig_valid_s2 <= 1'b0;
    end else begin
      time_valid_s2 <= time_valid_s1 && !cfg_tbase_load;
      trig_valid_s2 <= trig_valid_s1;
    end
  end

  // Take the sum of local time and the difference, modulo 2^24, as the timestamp itself with a
  // carry when it lies below local time. Only the sign needs the subtraction, which then starts
  // from flops rather than from the input port.
  assign time_difference = time_stamp_s1 - time_base_s1[TimestampW-1:0];

  always_ff @(posedge clk) begin
    if (time_valid_s1 || trig_valid_s1) begin
      time_low_sum_s2 <= {time_stamp_s1 < time_base_s1[HalfW-1:0], time_stamp_s1};
      time_high_s2 <= time_base_s1[TimeW-1:HalfW];
      time_high_inc_s2 <= time_base_s1[TimeW-1:HalfW] + 1'b1;
      time_high_dec_s2 <= time_base_s1[TimeW-1:HalfW] - 1'b1;
      time_diff_negative_s2 <= time_difference[TimestampW-1];
    end
  end

  // Carry in plus sign extension gives -1, 0 or +1 on the high half. The three candidates are
  // registered in the stage before, so only a select lies in front of local time.
  always_comb begin
    time_high_adjust = time_high_s2;
    if (time_low_sum_s2[HalfW] && !time_diff_negative_s2) begin
      time_high_adjust = time_high_inc_s2;
    end else if (!time_low_sum_s2[HalfW] && time_diff_negative_s2) begin
      time_high_adjust = time_high_dec_s2;
    end
    time_loaded = {time_high_adjust, time_low_sum_s2[HalfW-1:0]};
  end

  // Flag a negative time
  assign time_below_zero = (time_high_s2 == '0) && !time_low_sum_s2[HalfW] && time_diff_negative_s2;

  // Forward extended triggers
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      trig_valid_s3 <= 1'b0;
    end else begin
      trig_valid_s3 <= trig_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (trig_valid_s2) begin
      trig_time_s3 <= time_loaded;
      trig_negative_s3 <= time_below_zero;
    end
  end

  // Load or advance time
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      phase_q <= '0;
      local_time_q <= '0;
    end else if (cfg_tbase_load) begin
      phase_q <= '0;
      local_time_q <= cfg_tbase_time;
    end else if (time_valid_s2) begin
      phase_q <= '0;
      local_time_q <= time_loaded;
    end else if (tick_q) begin
      phase_q <= '0;
      local_time_q <= local_time_inc;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // Tick every 15 cycles. The flag is formed from the next phase, so it leaves from a flop and
  // selects the time load without a decode.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      tick_q <= 1'b0;
    end else begin
      tick_q <= !cfg_tbase_load && !time_valid_s2 && !tick_q &&
          phase_q == PhaseW'(CyclesPerTick - 2);
    end
  end

  // Add the tick a cycle ahead, in halves joined by the low carry. Local time holds for at least
  // 14 cycles before a tick, so the halves are always current when the tick takes them.
  always_ff @(posedge clk) begin
    local_low_inc_q  <= {1'b0, local_time_q[HalfW-1:0]} + 1'b1;
    local_high_inc_q <= local_time_q[TimeW-1:HalfW] + 1'b1;
  end

  assign local_time_inc = {
    local_low_inc_q[HalfW] ? local_high_inc_q : local_time_q[TimeW-1:HalfW],
    local_low_inc_q[HalfW-1:0]
  };

  assign tbase_local_time = local_time_q;
  assign tbase_tick = tick_q;
  assign tbase_trig_valid = trig_valid_s3;
  assign tbase_trig_time = trig_time_s3;
  assign tbase_trig_negative = trig_negative_s3;

endmodule
