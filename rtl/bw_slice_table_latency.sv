// Record latency and emitted epoch

module bw_slice_table_latency
  import bw_pkg::*;
#(
    parameter int unsigned LatencyW = 32
) (
    input logic clk,
    input logic rst_n,
    input logic st_lat_run_start,
    input logic [LatencyW-1:0] st_lat_local_time,

    // Lane that takes each record and the record's epoch
    input logic [NumUplinks-1:0] us_st_start_lane,
    input epoch_t st_lat_rec_epoch,

    // Lane completions, and the last beat of each record leaving its uplink
    input logic [NumUplinks-1:0] fmt_st_done_valid,
    input lane_done_t [NumUplinks-1:0] fmt_st_done,
    input logic [NumUplinks-1:0] us_st_last_beat,

    // Slot of the completion taken this cycle, and its slice
    output slot_t lat_st_pick_slot,
    input logic [LatencyW-1:0] st_lat_pick_start,
    input slice_ticks_t st_lat_pick_ticks,

    // Queued completion slots
    output slot_mask_t lat_st_pending_slots,
    output epoch_t lat_st_emitted_epoch,

    output logic st_mon_latency_valid,
    output logic [LatencyW-1:0] st_mon_latency_ticks
);

  localparam int unsigned PartW = 16;

  logic [NumUplinks-1:0] start_lane_q;
  epoch_t start_epoch_q;
  epoch_t lane_epoch_q[NumUplinks];
  epoch_t done_epoch_q[NumUplinks];
  logic [NumUplinks-1:0] waiting_q;
  logic [NumUplinks-1:0] pending_q;
  slot_t slot_q[NumUplinks];
  logic [LatencyW-1:0] time_q[NumUplinks];
  logic [NumUplinks-1:0] pick;
  logic pick_valid;
  logic [LatencyW-1:0] pick_time;
  epoch_t pick_epoch;

  logic valid_s1;
  logic [LatencyW-1:0] start_s1;
  slice_ticks_t ticks_s1;
  logic [LatencyW-1:0] time_s1;
  epoch_t epoch_s1;
  (* keep *) logic [PartW+1:0] low_difference;
  (* keep *) logic [LatencyW-PartW-1:0] high_difference;
  (* keep *) logic [LatencyW-PartW-1:0] high_less_one;
  (* keep *) logic [LatencyW-PartW-1:0] high_less_two;
  logic valid_s2;
  logic [PartW+1:0] low_s2;
  logic [LatencyW-PartW-1:0] high_s2;
  logic [LatencyW-PartW-1:0] high_less_one_s2;
  logic [LatencyW-PartW-1:0] high_less_two_s2;
  logic latency_valid_q;
  logic [LatencyW-1:0] latency_ticks_q;
  logic [LatencyW-PartW-1:0] latency_high;

  epoch_t emitted_epoch_q;
  epoch_t emitted_distance;

  // Pick completions, lowest lane first
  always_comb begin
    pick = '0;
    for (int lane = NumUplinks - 1; lane >= 0; lane--) begin
      if (pending_q[lane]) begin
        pick = '0;
        pick[lane] = 1'b1;
      end
    end
  end

  always_comb begin
    pick_valid = |pending_q;
    lat_st_pick_slot = '0;
    pick_time = '0;
    pick_epoch = '0;
    lat_st_pending_slots = '0;
    for (int lane = 0; lane < NumUplinks; lane++) begin
      if (pick[lane]) begin
        lat_st_pick_slot = slot_q[lane];
        pick_time = time_q[lane];
        pick_epoch = done_epoch_q[lane];
      end
      if (pending_q[lane] || waiting_q[lane]) begin
        lat_st_pending_slots[slot_q[lane]] = 1'b1;
      end
    end
  end

  // Register the lane pick, which reaches the unit late through the scheduler. A lane completes
  // no earlier than eight beats after its start, so the registered epoch is always in place.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_lane_q <= '0;
    end else begin
      start_lane_q <= us_st_start_lane;
    end
  end

  always_ff @(posedge clk) begin
    start_epoch_q <= st_lat_rec_epoch;
  end

  // Take the time when the record's last beat leaves the uplink. The lane completes when that
  // beat enters the uplink's register slice, which can hold it through XOFF, and the beat never
  // leaves before the completion, so the first last beat at or after it is the record's own.
  for (genvar lane = 0; lane < NumUplinks; lane++) begin : g_lane
    logic beat_now;

    assign beat_now = us_st_last_beat[lane] && (fmt_st_done_valid[lane] || waiting_q[lane]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q[lane] <= 1'b0;
      end else if (beat_now) begin
        waiting_q[lane] <= 1'b0;
      end else if (fmt_st_done_valid[lane]) begin
        waiting_q[lane] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[lane] <= 1'b0;
      end else if (beat_now) begin
        pending_q[lane] <= 1'b1;
      end else if (pick[lane]) begin
        pending_q[lane] <= 1'b0;
      end
    end

    // Keep the record's own epoch, because an event reports the slot of the first slice its
    // window covers, which can belong to an earlier epoch than the slice that holds T
    always_ff @(posedge clk) begin
      if (start_lane_q[lane]) begin
        lane_epoch_q[lane] <= start_epoch_q;
      end
      if (fmt_st_done_valid[lane]) begin
        slot_q[lane] <= fmt_st_done[lane].slot;
        done_epoch_q[lane] <= lane_epoch_q[lane];
      end
      if (beat_now) begin
        time_q[lane] <= st_lat_local_time;
      end
    end
  end

  // Read start and length
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      start_s1 <= st_lat_pick_start;
      ticks_s1 <= st_lat_pick_ticks;
      time_s1  <= pick_time;
      epoch_s1 <= pick_epoch;
    end
  end

  // Form the latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  // Subtract the start and the length from the completion time, the low half in one 18-bit sum
  // and the high half without a borrow and with one or two, so that no 32-bit carry chain is
  // built. Adding the complement gives the difference less one. The parts are kept, or synthesis
  // joins them into one chain.
  assign low_difference = {2'b0, time_s1[PartW-1:0]} - {2'b0, start_s1[PartW-1:0]} -
      (PartW + 2)'(ticks_s1);
  assign high_difference = time_s1[LatencyW-1:PartW] - start_s1[LatencyW-1:PartW];
  assign high_less_one = time_s1[LatencyW-1:PartW] + ~start_s1[LatencyW-1:PartW];
  assign high_less_two = time_s1[LatencyW-1:PartW] + ~start_s1[LatencyW-1:PartW] - 1'b1;

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      low_s2 <= low_difference;
      high_s2 <= high_difference;
      high_less_one_s2 <= high_less_one;
      high_less_two_s2 <= high_less_two;
    end
  end

  // Pick the high half by the borrow of the low half, which is one where its top bits read 11
  // and two where they read 10. The difference is read as signed because the low time bits can
  // wrap, and a record finished before its slice ends (after a stop) counts as zero.
  always_comb begin
    unique case (low_s2[PartW+1:PartW])
      2'b00:   latency_high = high_s2;
      2'b11:   latency_high = high_less_one_s2;
      default: latency_high = high_less_two_s2;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latency_valid_q <= 1'b0;
      latency_ticks_q <= '0;
    end else begin
      latency_valid_q <= valid_s2;
      if (valid_s2) begin
        latency_ticks_q <= latency_high[LatencyW-PartW-1] ? '0 : {latency_high, low_s2[PartW-1:0]};
      end
    end
  end

  // Keep the newest emitted epoch in serial-number order, because lanes finish out of order
  assign emitted_distance = epoch_s1 - emitted_epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emitted_epoch_q <= '0;
    end else if (st_lat_run_start) begin
      emitted_epoch_q <= '0;
    end else if (valid_s1 && !emitted_distance[EpochW-1]) begin
      emitted_epoch_q <= epoch_s1;
    end
  end

  assign lat_st_emitted_epoch = emitted_epoch_q;
  assign st_mon_latency_valid = latency_valid_q;
  assign st_mon_latency_ticks = latency_ticks_q;

endmodule
