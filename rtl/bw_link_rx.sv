// Front-end link receiver

module bw_link_rx
  import bw_pkg::*;
(

    input logic clk,
    input logic rst_n,

    // PHY input
    input logic phy_rx_valid,
    input logic [31:0] phy_rx_data,
    input logic phy_rx_ctrl,

    // Local time for timestamp extension, and the run start that forgets the newest time
    input tick_time_t tbase_rx_local_time,
    input logic st_rx_run_start,

    // Items to the router
    output logic rx_rtr_valid,
    input logic rtr_rx_ready,
    output rx_item_t rx_rtr_item,

    // Receiver buffer fill level
    output logic [$clog2(RxFifoDepth + 1)-1:0] rx_adm_level,

    // Activity and statistics
    output logic rx_wm_activity,
    output logic rx_wm_capture,
    output age_t rx_wm_age,
    output rx_events_t rx_mon_events,
    output rx_counters_t rx_mon_counters
);

  logic local_rst_n;

  // Register the core reset inside the unit
  bw_reset_stage u_reset_stage (
      .clk(clk),
      .rst_n(rst_n),
      .rst_stage_n(local_rst_n)
  );

  localparam int unsigned HalfW = TimeW / 2;
  localparam int unsigned QuarterW = HalfW / 2;
  localparam int unsigned StampHalfW = TimestampW / 2;
  localparam int unsigned HitOffsetHighW = TimeW - HitOffsetW;
  localparam int unsigned LockCountW = $clog2(LockGoodWords);
  localparam int unsigned BadCountW = $clog2(LockBadEvents + 2);
  localparam int unsigned CrcW = 16;
  localparam int unsigned HitsLowW = 8;
  localparam logic [CrcW-1:0] CrcInit = 16'hFFFF;

  // The lag is taken in three 16-bit parts. A lag of 2^29 ticks or more saturates the age, and
  // so does any lag at or above AgeSaturateTicks, where 15 x lag + CaptureAge passes 2^32 - 1.
  // The tracker loads the age nine cycles after the word is presented, two cycles after the
  // point its silence count restarts from, so the loaded age carries those cycles already.
  localparam int unsigned PartW = 16;
  localparam int unsigned LagW = 29;
  localparam int unsigned LowW = 20;
  localparam logic [3:0] CaptureAge = 4'd8;
  localparam logic [LagW-1:0] AgeSaturateTicks = LagW'(286_331_153);

  // Front-end word fields
  localparam int unsigned FeTypeLsb = 28;
  localparam int unsigned FeOffsetLsb = 24;
  localparam int unsigned FeCountLsb = 16;

  // Plausibility limits as 24-bit differences
  localparam logic [TimestampW-1:0] AheadLimit = TimestampW'(PlausibleAheadTicks);
  localparam logic [TimestampW-1:0] BehindLimit = TimestampW'(-PlausibleBehindTicks);

  typedef enum logic [2:0] {
    WORD_HIT,
    WORD_HEADER,
    WORD_IDLE,
    WORD_TRAILER,
    WORD_UNKNOWN
  } word_kind_e;

  typedef enum logic [1:0] {
    FRAME_OUT,
    FRAME_OPEN,
    FRAME_SKIP,
    FRAME_DROP
  } frame_state_e;

  // Word type as one flag per kind, each set only for a valid word
  typedef struct packed {
    logic hit;
    logic header;
    logic idle;
    logic trailer;
    logic unknown;
  } word_class_t;

  // Halves of a 48-bit less-than, registered before they are combined
  typedef struct packed {
    logic high_less;
    logic high_equal;
    logic low_less;
  } time_compare_t;

  function automatic time_compare_t compare_time(input tick_time_t a, input tick_time_t b);
    compare_time.high_less  = a[TimeW-1:HalfW] < b[TimeW-1:HalfW];
    compare_time.high_equal = a[TimeW-1:HalfW] == b[TimeW-1:HalfW];
    compare_time.low_less   = a[HalfW-1:0] < b[HalfW-1:0];
  endfunction

  function automatic logic time_less(input time_compare_t compare);
    return compare.high_less || (compare.high_equal && compare.low_less);
  endfunction

  // Input stage
  logic word_valid_s1;
  logic [31:0] word_data_s1;
  logic word_ctrl_s1;
  tick_time_t local_time_s1;
  word_kind_e word_kind_s1;

  // Difference stage
  logic word_valid_s2;
  word_kind_e word_kind_s2;
  timestamp_t timestamp_s2;
  logic [StampHalfW:0] diff_low_s2;
  logic [StampHalfW:0] diff_high_s2;
  logic [StampHalfW:0] diff_high_dec_s2;
  timestamp_t time_diff;
  logic time_borrow;
  logic [HalfW-1:0] local_high_s2;
  logic [HalfW-1:0] local_low_s2;
  logic [QuarterW:0] local_lower_inc_s2;
  logic [QuarterW:0] local_lower_inc2_s2;
  logic [QuarterW:0] local_lower_dec_s2;
  logic [QuarterW-1:0] local_upper_inc_s2;
  logic [QuarterW-1:0] local_upper_dec_s2;
  logic [QuarterW-1:0] local_upper;
  logic [HalfW-1:0] local_high_inc;
  logic [HalfW-1:0] local_high_dec;
  logic [HalfW-1:0] local_high_inc2;
  logic [HitOffsetW-1:0] hit_offset_s2;
  payload_t hit_payload_s2;
  logic [FrameHitCountW-1:0] trailer_count_s2;
  logic [CrcW-1:0] crc_term_s1;
  logic [CrcW-1:0] crc_term_s2;
  logic [CrcW-1:0] crc_q;
  logic [CrcW-1:0] crc_seed;
  logic [CrcW-1:0] crc_shift;

  // Extended time stage
  logic word_valid_s3;
  word_kind_e word_kind_s3;
  tick_time_t word_time_s3;
  logic implausible_s3;
  logic [HitOffsetW-1:0] hit_offset_s3;
  payload_t hit_payload_s3;
  logic [FrameHitCountW-1:0] trailer_count_s3;
  logic crc_match_s3;
  tick_time_t local_time_s3;
  logic [HalfW-1:0] word_time_high_inc_s3;
  logic [HalfW-HitOffsetW:0] word_middle_inc_s3;
  logic [HalfW-1:0] word_time_high;
  logic [HalfW-1:0] word_time_high_inc;

  // Decision stage
  logic word_valid_s4;
  word_class_t word_class_s4;
  (* keep *) logic header_load_s4;
  (* keep *) logic hit_load_s4;
  (* keep *) logic trailer_load_s4;
  logic word_idle_s4;
  tick_time_t word_time_s4;
  logic [HitOffsetHighW-1:0] word_high_inc_s4;
  logic implausible_s4;
  logic [HitOffsetW-1:0] hit_offset_s4;
  payload_t hit_payload_s4;
  logic crc_match_s4;
  tick_time_t local_time_s4;
  logic ahead_idle_s4;
  logic behind_idle_s4;
  logic behind_frame_s4;
  logic behind_capture_s4;
  logic behind_held_s4;
  logic behind_accepted;
  logic count_mismatch_s4;
  logic hit_malformed_s4;

  // Link state
  logic locked_q;
  logic [LockCountW-1:0] good_run_q;
  logic [BadCountW-1:0] bad_run_q;
  frame_state_e frame_state_q;
  logic [FrameHitCountW-1:0] frame_hits_q;
  logic [HitOffsetW-1:0] last_offset_q;
  tick_time_t frame_time_q;
  logic [HitOffsetHighW-1:0] frame_high_inc_q;
  tick_time_t frame_last_time_q;
  tick_time_t accepted_time_q;
  logic accepted_update_q;
  logic ahead_select_q;
  logic capture_select_q;
  logic accepted_valid_q;

  // Decision results
  logic locked_d;
  logic [LockCountW-1:0] good_run_d;
  logic [BadCountW-1:0] bad_run_d;
  frame_state_e frame_state_d;
  logic frame_start;
  logic hit_accept;
  logic hit_dropped;
  logic frame_dropped_good;
  logic marker_accept;
  logic frame_accept;
  logic frame_open;
  logic frame_drop;
  logic hit_counted;
  logic timestamp_bad;
  logic trailer_bad;
  logic [FrameHitCountW-1:0] frame_hits_plus;
  logic lock_loss;
  logic [BadCountW-1:0] bad_events;
  logic [BadCountW-1:0] bad_sum;
  rx_events_t events_d;
  logic [HitOffsetW:0] hit_low_sum;
  tick_time_t hit_time;

  // FIFO interface
  logic fifo_write;
  rx_item_t fifo_write_item;
  logic fifo_commit;
  logic fifo_rollback;
  logic fifo_visible_full;
  logic fifo_full;
  logic fifo_full_for_idle;

  // Link statistics
  rx_events_t events_all;
  rx_events_t events_s5;
  logic frame_accept_s5;
  logic [31:0] hits_sum_s5;
  logic [HitsLowW:0] hits_low_sum;
  logic [31-HitsLowW:0] hits_high_inc_q;
  logic [31:0] frames_inc_q;
  rx_counters_t counters_q;

  // Newest time capture
  logic capture_idle;
  logic capture_trailer;
  logic capture_valid_s5;
  logic capture_idle_s5;
  logic capture_idle_bad_s5;
  logic capture_idle_full_s5;
  logic capture_trailer_s5;
  tick_time_t capture_time_s5;
  tick_time_t capture_local_s5;
  logic capture_valid_s6;
  tick_time_t capture_time_s6;
  time_compare_t after_newest_s6;
  time_compare_t after_previous_s6;
  logic [PartW:0] lag_low_s6;
  logic [PartW:0] lag_middle_s6;
  logic [PartW:0] lag_middle_dec_s6;
  logic [PartW:0] lag_high_s6;
  logic [PartW:0] lag_high_dec_s6;
  logic capture_later;
  logic newest_valid_q;
  logic previous_loaded_q;
  tick_time_t newest_time_q;
  logic [PartW:0] lag_middle;
  logic [PartW:0] lag_high;
  logic capture_valid_s7;
  logic lag_ahead_s7;
  logic lag_far_s7;
  logic [LagW-1:0] lag_ticks_s7;
  logic capture_valid_s8;
  logic lag_ahead_s8;
  logic lag_saturate_s8;
  logic [LowW:0] cycles_low_s8;
  logic [AgeW-LowW-1:0] cycles_high_a_s8;
  logic [LagW-LowW-1:0] cycles_high_b_s8;
  logic [AgeW-LowW-1:0] cycles_high;
  logic capture_valid_s9;
  age_t capture_age_s9;

  // Register the PHY word
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      word_valid_s1 <= 1'b0;
    end else begin
      word_valid_s1 <= phy_rx_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (phy_rx_valid) begin
      word_data_s1  <= phy_rx_data;
      word_ctrl_s1  <= phy_rx_ctrl;
      local_time_s1 <= tbase_rx_local_time;
    end
  end

  assign rx_wm_activity = word_valid_s1;

  // Decode the word type
  always_comb begin
    if (!word_ctrl_s1) begin
      word_kind_s1 = WORD_HIT;
    end else begin
      unique case (word_data_s1[FeTypeLsb+:4])
        FeTypeHeader: word_kind_s1 = WORD_HEADER;
        FeTypeIdle: word_kind_s1 = WORD_IDLE;
        FeTypeTrailer: word_kind_s1 = WORD_TRAILER;
        default: word_kind_s1 = WORD_UNKNOWN;
      endcase
    end
  end

  // Fold the word into its CRC term
  bw_crc16 #(
      .DATA_W(32)
  ) u_crc16_data (
      .crc_in('0),
      .data(word_data_s1),
      .crc_out(crc_term_s1)
  );

  // Subtract local time in halves
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      word_valid_s2 <= 1'b0;
    end else begin
      word_valid_s2 <= word_valid_s1;
    end
  end

  // Load the stage from the word registers every cycle, so the word valid drives only the valid
  // chain and the activity port. The word registers change only with a word, so the stage holds
  // the same values as a load on the valid.
  always_ff @(posedge clk) begin
    word_kind_s2 <= word_kind_s1;
    timestamp_s2 <= word_data_s1[TimestampW-1:0];
    diff_low_s2 <= {1'b0, word_data_s1[StampHalfW-1:0]} - {1'b0, local_time_s1[StampHalfW-1:0]};
    diff_high_s2 <= {1'b0, word_data_s1[TimestampW-1:StampHalfW]} -
        {1'b0, local_time_s1[TimestampW-1:StampHalfW]};
    diff_high_dec_s2 <= {1'b0, word_data_s1[TimestampW-1:StampHalfW]} +
        ~{1'b0, local_time_s1[TimestampW-1:StampHalfW]};
    local_high_s2 <= local_time_s1[TimeW-1:HalfW];
    local_low_s2 <= local_time_s1[HalfW-1:0];
    local_lower_inc_s2 <= {1'b0, local_time_s1[HalfW+QuarterW-1:HalfW]} + 1'b1;
    local_lower_inc2_s2 <= {1'b0, local_time_s1[HalfW+QuarterW-1:HalfW]} + (QuarterW + 1)'(2);
    local_lower_dec_s2 <= {1'b0, local_time_s1[HalfW+QuarterW-1:HalfW]} - 1'b1;
    local_upper_inc_s2 <= local_time_s1[TimeW-1:HalfW+QuarterW] + 1'b1;
    local_upper_dec_s2 <= local_time_s1[TimeW-1:HalfW+QuarterW] - 1'b1;
    hit_offset_s2 <= word_data_s1[FeOffsetLsb+:HitOffsetW];
    hit_payload_s2 <= word_data_s1[PayloadW-1:0];
    trailer_count_s2 <= word_data_s1[FeCountLsb+:FrameHitCountW];
    crc_term_s2 <= crc_term_s1;
  end

  // Run the frame CRC a stage after the word. The CRC is linear, so the word's term is folded
  // in the stage ahead and only the shifted seed is formed here. The trailer in this stage still
  // meets the CRC of every word before it, as it did a stage earlier.
  assign crc_seed = (word_kind_s2 == WORD_HEADER) ? CrcInit : crc_q;

  bw_crc16 #(
      .DATA_W(32)
  ) u_crc16_seed (
      .crc_in(crc_seed),
      .data('0),
      .crc_out(crc_shift)
  );

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      crc_q <= CrcInit;
    end else if (word_valid_s2 && (word_kind_s2 == WORD_HEADER || word_kind_s2 == WORD_HIT)) begin
      crc_q <= crc_shift ^ crc_term_s2;
    end
  end

  // Join the quarters of the local time steps by their carries. The steps are registered in
  // quarters because a 24-bit increment in the stage ahead is a long ripple.
  assign local_upper = local_high_s2[HalfW-1:QuarterW];
  assign local_high_inc = {
    local_lower_inc_s2[QuarterW] ? local_upper_inc_s2 : local_upper,
    local_lower_inc_s2[QuarterW-1:0]
  };
  assign local_high_inc2 = {
    local_lower_inc2_s2[QuarterW] ? local_upper_inc_s2 : local_upper,
    local_lower_inc2_s2[QuarterW-1:0]
  };
  assign local_high_dec = {
    local_lower_dec_s2[QuarterW] ? local_upper_dec_s2 : local_upper,
    local_lower_dec_s2[QuarterW-1:0]
  };

  // Join the difference halves by the low borrow, then pick the upper half nearest local time
  // and check plausibility
  assign time_diff = {
    diff_low_s2[StampHalfW] ? diff_high_dec_s2[StampHalfW-1:0] : diff_high_s2[StampHalfW-1:0],
    diff_low_s2[StampHalfW-1:0]
  };
  assign time_borrow = diff_low_s2[StampHalfW] ? diff_high_dec_s2[StampHalfW] :
      diff_high_s2[StampHalfW];

  always_comb begin
    word_time_high = local_high_s2;
    word_time_high_inc = local_high_inc;
    if (time_borrow && !time_diff[TimestampW-1]) begin
      word_time_high = local_high_inc;
      word_time_high_inc = local_high_inc2;
    end else if (!time_borrow && time_diff[TimestampW-1]) begin
      word_time_high = local_high_dec;
      word_time_high_inc = local_high_s2;
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      word_valid_s3 <= 1'b0;
    end else begin
      word_valid_s3 <= word_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid_s2) begin
      word_kind_s3 <= word_kind_s2;
      word_time_s3 <= {word_time_high, timestamp_s2};
      word_time_high_inc_s3 <= word_time_high_inc;
      word_middle_inc_s3 <= {1'b0, timestamp_s2[TimestampW-1:HitOffsetW]} + 1'b1;
      implausible_s3 <= time_diff[TimestampW-1] ? (time_diff < BehindLimit)
                                                   : (time_diff > AheadLimit);
      hit_offset_s3 <= hit_offset_s2;
      hit_payload_s3 <= hit_payload_s2;
      trailer_count_s3 <= trailer_count_s2;
      crc_match_s3 <= timestamp_s2[CrcW-1:0] == crc_q;
      local_time_s3 <= {local_high_s2, local_low_s2};
    end
  end

  // Compare with the last accepted time and with the two times the word ahead
  // may accept this cycle. The decision stage picks the right one.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      word_valid_s4 <= 1'b0;
    end else begin
      word_valid_s4 <= word_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid_s3) begin
      word_idle_s4 <= word_kind_s3 == WORD_IDLE;
      word_time_s4 <= word_time_s3;
      // Take the high part plus one from increments of the previous stage
      word_high_inc_s4 <= word_middle_inc_s3[HalfW-HitOffsetW] ?
          {word_time_high_inc_s3, word_middle_inc_s3[HalfW-HitOffsetW-1:0]} :
          {word_time_s3[TimeW-1:HalfW], word_middle_inc_s3[HalfW-HitOffsetW-1:0]};
      implausible_s4 <= implausible_s3;
      hit_offset_s4 <= hit_offset_s3;
      hit_payload_s4 <= hit_payload_s3;
      crc_match_s4 <= crc_match_s3;
      local_time_s4 <= local_time_s3;
    end
  end

  // Decode the word type into flags for the decision stage
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      word_class_s4 <= '0;
    end else begin
      word_class_s4.hit <= word_valid_s3 && word_kind_s3 == WORD_HIT;
      word_class_s4.header <= word_valid_s3 && word_kind_s3 == WORD_HEADER;
      word_class_s4.idle <= word_valid_s3 && word_kind_s3 == WORD_IDLE;
      word_class_s4.trailer <= word_valid_s3 && word_kind_s3 == WORD_TRAILER;
      word_class_s4.unknown <= word_valid_s3 && word_kind_s3 == WORD_UNKNOWN;
    end
  end

  // Copy the header, hit and trailer flags for the wide loads of the frame times and the hit
  // count. The keep attribute holds the copies apart from the word flags, so the frame decision
  // does not wait behind the buffers of the wide enables.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      header_load_s4  <= 1'b0;
      hit_load_s4     <= 1'b0;
      trailer_load_s4 <= 1'b0;
    end else begin
      header_load_s4  <= word_valid_s3 && word_kind_s3 == WORD_HEADER;
      hit_load_s4     <= word_valid_s3 && word_kind_s3 == WORD_HIT;
      trailer_load_s4 <= word_valid_s3 && word_kind_s3 == WORD_TRAILER;
    end
  end

  // Check the word against the frame and accepted time that the word ahead leaves behind. The
  // checks are formed for every outcome of the word ahead from registers. The frame checks are
  // selected by its decision. The time check is registered against every time the decision stage
  // may hold and selected there, because a late select here is moved into the 48-bit compare by
  // synthesis. For the same reason both times the word ahead can leave are compared, and its idle
  // flag is registered to pick one in the decision stage.
  assign frame_hits_plus = frame_hits_q + 1'b1;

  always_ff @(posedge clk) begin
    if (word_valid_s3) begin
      ahead_idle_s4 <= word_idle_s4;
      behind_idle_s4 <= time_less(compare_time(word_time_s3, word_time_s4));
      behind_frame_s4 <= time_less(compare_time(word_time_s3, frame_last_time_q));
      behind_capture_s4 <= time_less(compare_time(word_time_s3, capture_time_s5));
      behind_held_s4 <= time_less(compare_time(word_time_s3, accepted_time_q));

      if (frame_start) begin
        count_mismatch_s4 <= trailer_count_s3 != '0;
        hit_malformed_s4  <= 1'b0;
      end else if (hit_counted) begin
        count_mismatch_s4 <= trailer_count_s3 != frame_hits_plus;
        hit_malformed_s4  <= (frame_hits_plus == FrameHitCountW'(FrameMaxHits)) ||
            (hit_offset_s3 < hit_offset_s4);
      end else begin
        count_mismatch_s4 <= trailer_count_s3 != frame_hits_q;
        hit_malformed_s4  <= (frame_hits_q == FrameHitCountW'(FrameMaxHits)) ||
            (hit_offset_s3 < last_offset_q);
      end
    end
  end

  // Add the hit offset
  assign hit_low_sum = {1'b0, frame_time_q[HitOffsetW-1:0]} + {1'b0, hit_offset_s4};
  assign hit_time = {
    hit_low_sum[HitOffsetW] ? frame_high_inc_q : frame_time_q[TimeW-1:HitOffsetW],
    hit_low_sum[HitOffsetW-1:0]
  };

  always_comb begin
    if (ahead_select_q) begin
      behind_accepted = ahead_idle_s4 ? behind_idle_s4 : behind_frame_s4;
    end else if (capture_select_q) begin
      behind_accepted = behind_capture_s4;
    end else begin
      behind_accepted = behind_held_s4;
    end
  end

  assign timestamp_bad = implausible_s4 || (accepted_valid_q && behind_accepted);

  // Check FIFO room. An idle inside a frame finds the room left after the rollback.
  assign frame_open = frame_state_q == FRAME_OPEN;
  assign frame_drop = frame_state_q == FRAME_DROP;
  assign fifo_full_for_idle = frame_open ? fifo_visible_full : fifo_full;
  assign trailer_bad = count_mismatch_s4 || !crc_match_s4;

  // Decide the FIFO actions as flat terms of the word flags. Each term is one case of the
  // frame state table below, written out so the late actions reach the FIFO through few levels.
  assign frame_start = locked_q && word_class_s4.header && !timestamp_bad;
  assign marker_accept = locked_q && word_class_s4.idle && !timestamp_bad && !fifo_full_for_idle;
  assign frame_accept = locked_q && word_class_s4.trailer && frame_open && !trailer_bad;
  assign frame_dropped_good = locked_q && word_class_s4.trailer && frame_drop && !trailer_bad;
  assign hit_accept = locked_q && word_class_s4.hit && frame_open && !hit_malformed_s4 &&
      !fifo_full;
  assign hit_dropped = locked_q && word_class_s4.hit && !hit_malformed_s4 &&
      ((frame_open && fifo_full) || frame_drop);
  assign hit_counted = hit_accept || hit_dropped;
  assign fifo_rollback = locked_q && frame_open && (word_class_s4.header || word_class_s4.idle ||
      word_class_s4.unknown || (word_class_s4.trailer && trailer_bad) ||
      (word_class_s4.hit && (hit_malformed_s4 || fifo_full)));

  // Advance the frame state and flag the word's errors
  always_comb begin
    frame_state_d = frame_state_q;
    events_d = '0;

    if (!locked_q) begin
      if (word_class_s4.header) begin
        frame_state_d = FRAME_SKIP;
      end else if (word_class_s4.idle || word_class_s4.trailer) begin
        frame_state_d = FRAME_OUT;
      end
    end else if (word_class_s4.header) begin
      events_d.framing_error = frame_open;
      events_d.timestamp_error = timestamp_bad;
      frame_state_d = timestamp_bad ? FRAME_SKIP : FRAME_OPEN;
    end else if (word_class_s4.idle) begin
      events_d.framing_error = frame_open;
      events_d.timestamp_error = timestamp_bad;
      events_d.overflow = !timestamp_bad && fifo_full_for_idle;
      frame_state_d = FRAME_OUT;
    end else if (word_class_s4.trailer) begin
      events_d.framing_error = (frame_state_q == FRAME_OUT) || (frame_open && count_mismatch_s4);
      events_d.crc_error = frame_open && !count_mismatch_s4 && !crc_match_s4;
      frame_state_d = FRAME_OUT;
    end else if (word_class_s4.unknown) begin
      events_d.framing_error = 1'b1;
      frame_state_d = FRAME_SKIP;
    end else if (word_class_s4.hit) begin
      if (frame_state_q == FRAME_OUT) begin
        events_d.framing_error = 1'b1;
        frame_state_d = FRAME_SKIP;
      end else if (frame_open || frame_drop) begin
        // Follow a frame dropped for a full buffer to its trailer, whose checks decide
        // whether its time still counts for the link's age
        if (hit_malformed_s4) begin
          events_d.framing_error = frame_open;
          frame_state_d = FRAME_SKIP;
        end else if (frame_open && fifo_full) begin
          events_d.overflow = 1'b1;
          frame_state_d = FRAME_DROP;
        end
      end
    end
  end

  // Track lock. A word with a good frame or idle clears the bad run, otherwise its error
  // events add to it. Overflows are left out, because they come from back-pressure inside
  // the block and not from the link.
  assign bad_events = BadCountW'(events_d.framing_error) + BadCountW'(events_d.crc_error) +
      BadCountW'(events_d.timestamp_error);
  assign bad_sum = bad_run_q + bad_events;
  assign lock_loss = word_valid_s4 && locked_q && !marker_accept && !frame_accept &&
      (bad_sum >= BadCountW'(LockBadEvents));

  always_comb begin
    locked_d   = locked_q;
    good_run_d = good_run_q;
    bad_run_d  = bad_run_q;
    if (word_valid_s4 && !locked_q) begin
      if (word_class_s4.unknown) begin
        good_run_d = '0;
      end else if (!word_class_s4.hit) begin
        if (good_run_q == LockCountW'(LockGoodWords - 1)) begin
          locked_d   = 1'b1;
          good_run_d = '0;
          bad_run_d  = '0;
        end else begin
          good_run_d = good_run_q + 1'b1;
        end
      end
    end else if (word_valid_s4) begin
      if (marker_accept || frame_accept) begin
        bad_run_d = '0;
      end else if (lock_loss) begin
        locked_d  = 1'b0;
        bad_run_d = '0;
      end else begin
        bad_run_d = bad_sum;
      end
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      locked_q   <= 1'b0;
      good_run_q <= '0;
      bad_run_q  <= '0;
    end else if (word_valid_s4) begin
      locked_q   <= locked_d;
      good_run_q <= good_run_d;
      bad_run_q  <= bad_run_d;
    end
  end

  // Advance the frame state. A frame left open by a lock loss ends at the next
  // control word, which the unlocked branch handles before lock can return.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      frame_state_q <= FRAME_OUT;
    end else if (word_valid_s4) begin
      frame_state_q <= frame_state_d;
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      frame_hits_q  <= '0;
      last_offset_q <= '0;
    end else if (frame_start) begin
      frame_hits_q  <= '0;
      last_offset_q <= '0;
    end else if (hit_accept || hit_dropped) begin
      frame_hits_q  <= frame_hits_plus;
      last_offset_q <= hit_offset_s4;
    end
  end

  // Load the frame times on every header and hit word, so the wide enables hang on copies of the
  // word flags and not on the late decision. A word that is not taken leaves the frame skipped or
  // closed, and the times are loaded again by the next header before they are read.
  always_ff @(posedge clk) begin
    if (header_load_s4) begin
      frame_time_q <= word_time_s4;
      frame_high_inc_q <= word_high_inc_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (header_load_s4) begin
      frame_last_time_q <= word_time_s4;
    end else if (hit_load_s4) begin
      frame_last_time_q <= hit_time;
    end
  end

  // Keep the last accepted time
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      accepted_valid_q <= 1'b0;
    end else if (lock_loss) begin
      accepted_valid_q <= 1'b0;
    end else if (marker_accept || frame_accept) begin
      accepted_valid_q <= 1'b1;
    end
  end

  // Load the accepted time a cycle late from the capture register, which holds the same time,
  // to keep the 48 enables off the late accept. The comparison ahead covers the gap.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      accepted_update_q <= 1'b0;
    end else begin
      accepted_update_q <= marker_accept || frame_accept;
    end
  end

  // Select the time check with copies of the accept qualified by the word that reads them. They
  // differ from the load enable above, so synthesis keeps them apart, and the decision stage's
  // select does not share a net with 48 time bits.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      ahead_select_q   <= 1'b0;
      capture_select_q <= 1'b0;
    end else begin
      ahead_select_q   <= (marker_accept || frame_accept) && word_valid_s3;
      capture_select_q <= accepted_update_q && word_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (accepted_update_q) begin
      accepted_time_q <= capture_time_s5;
    end
  end

  // Write hits uncommitted, markers committed
  assign fifo_write  = hit_accept || marker_accept;
  assign fifo_commit = frame_accept || marker_accept;

  // Form the item from the word type, so the late accept only enables the write
  always_comb begin
    if (word_idle_s4) begin
      fifo_write_item.kind = ITEM_MARKER;
      fifo_write_item.tick_time = word_time_s4;
      fifo_write_item.payload = '0;
    end else begin
      fifo_write_item.kind = ITEM_HIT;
      fifo_write_item.tick_time = hit_time;
      fifo_write_item.payload = hit_payload_s4;
    end
  end

  bw_link_rx_fifo u_fifo (
      .clk(clk),
      .rst_n(local_rst_n),
      .write_valid(fifo_write),
      .write_item(fifo_write_item),
      .commit(fifo_commit),
      .rollback(fifo_rollback),
      .visible_full(fifo_visible_full),
      .full(fifo_full),
      .level(rx_adm_level),
      .out_valid(rx_rtr_valid),
      .out_ready(rtr_rx_ready),
      .out_item(rx_rtr_item)
  );

  // Register and count events
  always_comb begin
    events_all = events_d;
    events_all.lock_loss = lock_loss;
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      events_s5 <= '0;
      frame_accept_s5 <= 1'b0;
    end else begin
      events_s5 <= events_all;
      frame_accept_s5 <= frame_accept;
    end
  end

  // Add the frame's hits to the count a cycle ahead. Frames are accepted at least two cycles
  // apart, so the count does not change between the add and its use. The upper part plus one is
  // kept in a register beside the count, so the add only carries into a select.
  assign hits_low_sum = {1'b0, counters_q.hits[HitsLowW-1:0]} + (HitsLowW + 1)'(frame_hits_q);

  always_ff @(posedge clk) begin
    if (trailer_load_s4) begin
      hits_sum_s5 <= {
        hits_low_sum[HitsLowW] ? hits_high_inc_q : counters_q.hits[31:HitsLowW],
        hits_low_sum[HitsLowW-1:0]
      };
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      hits_high_inc_q <= (32 - HitsLowW)'(1);
    end else if (frame_accept_s5) begin
      hits_high_inc_q <= hits_sum_s5[31:HitsLowW] + 1'b1;
    end
  end

  // Keep the frame count plus one in a register of its own, so the accept only selects it. The
  // register follows the count a cycle later, which the spacing of accepts allows.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      frames_inc_q <= 32'd1;
    end else begin
      frames_inc_q <= counters_q.frames + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      counters_q <= '0;
    end else begin
      if (frame_accept_s5) begin
        counters_q.frames <= frames_inc_q;
        counters_q.hits   <= hits_sum_s5;
      end
      if (events_s5.crc_error) begin
        counters_q.crc_errors <= counters_q.crc_errors + 1'b1;
      end
      if (events_s5.framing_error) begin
        counters_q.framing_errors <= counters_q.framing_errors + 1'b1;
      end
      if (events_s5.lock_loss) begin
        counters_q.lock_losses <= counters_q.lock_losses + 1'b1;
      end
      if (events_s5.timestamp_error) begin
        counters_q.timestamp_errors <= counters_q.timestamp_errors + 1'b1;
      end
      if (events_s5.overflow) begin
        counters_q.overflows <= counters_q.overflows + 1'b1;
      end
      counters_q.locked <= locked_q;
    end
  end

  assign rx_mon_events = events_s5;
  assign rx_mon_counters = counters_q;

  // Capture the newest time from a good idle or a good trailer, with the local time it met. The
  // idle's checks are registered apart and joined in the next stage, so the late frame decision
  // only reaches one flop. The capture reads its own copy of the idle decode, to keep the load
  // off the word type that the frame decision reads.
  assign capture_idle = word_valid_s4 && locked_q && word_idle_s4;
  assign capture_trailer = frame_accept || frame_dropped_good;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      capture_idle_s5 <= 1'b0;
      capture_trailer_s5 <= 1'b0;
    end else begin
      capture_idle_s5 <= capture_idle && !st_rx_run_start;
      capture_trailer_s5 <= capture_trailer && !st_rx_run_start;
    end
  end

  always_ff @(posedge clk) begin
    capture_idle_bad_s5  <= timestamp_bad;
    capture_idle_full_s5 <= fifo_full_for_idle;
    if (word_valid_s4) begin
      capture_time_s5  <= word_idle_s4 ? word_time_s4 : frame_last_time_q;
      capture_local_s5 <= local_time_s4;
    end
  end

  assign capture_valid_s5 = capture_trailer_s5 ||
      (capture_idle_s5 && !capture_idle_bad_s5 && !capture_idle_full_s5);

  // Compare with the newest time and with the capture ahead, and take the lag in three parts
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      capture_valid_s6 <= 1'b0;
    end else begin
      capture_valid_s6 <= capture_valid_s5 && !st_rx_run_start;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_valid_s5) begin
      capture_time_s6 <= capture_time_s5;
      after_newest_s6 <= compare_time(newest_time_q, capture_time_s5);
      after_previous_s6 <= compare_time(capture_time_s6, capture_time_s5);
      lag_low_s6 <= {1'b0, capture_local_s5[PartW-1:0]} - {1'b0, capture_time_s5[PartW-1:0]};
      lag_middle_s6 <= {1'b0, capture_local_s5[2*PartW-1:PartW]} -
          {1'b0, capture_time_s5[2*PartW-1:PartW]};
      lag_middle_dec_s6 <= {1'b0, capture_local_s5[2*PartW-1:PartW]} +
          ~{1'b0, capture_time_s5[2*PartW-1:PartW]};
      lag_high_s6 <= {1'b0, capture_local_s5[TimeW-1:2*PartW]} -
          {1'b0, capture_time_s5[TimeW-1:2*PartW]};
      lag_high_dec_s6 <= {1'b0, capture_local_s5[TimeW-1:2*PartW]} +
          ~{1'b0, capture_time_s5[TimeW-1:2*PartW]};
    end
  end

  // Keep later times only
  assign capture_later = capture_valid_s6 && (!newest_valid_q || time_less(
      previous_loaded_q ? after_previous_s6 : after_newest_s6
  ));

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      newest_valid_q <= 1'b0;
      previous_loaded_q <= 1'b0;
    end else if (st_rx_run_start) begin
      newest_valid_q <= 1'b0;
      previous_loaded_q <= 1'b0;
    end else begin
      previous_loaded_q <= capture_later;
      if (capture_later) begin
        newest_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_later) begin
      newest_time_q <= capture_time_s6;
    end
  end

  // Let the borrows pick the parts, then clamp a time ahead to zero and mark a lag too large
  assign lag_middle = lag_low_s6[PartW] ? lag_middle_dec_s6 : lag_middle_s6;
  assign lag_high   = lag_middle[PartW] ? lag_high_dec_s6 : lag_high_s6;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      capture_valid_s7 <= 1'b0;
    end else begin
      capture_valid_s7 <= capture_later && !st_rx_run_start;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_valid_s6) begin
      lag_ahead_s7 <= lag_high[PartW];
      lag_far_s7   <= (lag_high[PartW-1:0] != '0) || (lag_middle[PartW-1:LagW-PartW] != '0);
      lag_ticks_s7 <= {lag_middle[LagW-PartW-1:0], lag_low_s6[PartW-1:0]};
    end
  end

  // Multiply the lag by 15 as 16 x lag - lag, with the cycles to the tracker in the low bits.
  // The low 20 bits are formed here and the upper 12 in the next stage, where a product past
  // 32 bits is already marked to saturate.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      capture_valid_s8 <= 1'b0;
    end else begin
      capture_valid_s8 <= capture_valid_s7 && !st_rx_run_start;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_valid_s7) begin
      lag_ahead_s8 <= lag_ahead_s7;
      lag_saturate_s8 <= lag_far_s7 || (lag_ticks_s7 >= AgeSaturateTicks);
      cycles_low_s8 <= {1'b0, lag_ticks_s7[LowW-5:0], CaptureAge} - {1'b0, lag_ticks_s7[LowW-1:0]};
      cycles_high_a_s8 <= lag_ticks_s7[AgeW-LowW+PartW-1:PartW];
      cycles_high_b_s8 <= lag_ticks_s7[LagW-1:LowW];
    end
  end

  assign cycles_high = cycles_high_a_s8 - (AgeW - LowW)'(cycles_high_b_s8) -
      (AgeW - LowW)'(cycles_low_s8[LowW]);

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      capture_valid_s9 <= 1'b0;
    end else begin
      capture_valid_s9 <= capture_valid_s8 && !st_rx_run_start;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_valid_s8) begin
      if (lag_ahead_s8) begin
        capture_age_s9 <= AgeW'(CaptureAge);
      end else if (lag_saturate_s8) begin
        capture_age_s9 <= '1;
      end else begin
        capture_age_s9 <= {cycles_high[AgeW-LowW-1:0], cycles_low_s8[LowW-1:0]};
      end
    end
  end

  assign rx_wm_capture = capture_valid_s9;
  assign rx_wm_age = capture_age_s9;

endmodule
