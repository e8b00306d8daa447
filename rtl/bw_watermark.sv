// Watermark tracker

module bw_watermark
  import bw_pkg::*;
(

    input logic clk,
    input logic rst_n,

    // Link times from the router, and the links with an item not yet granted
    input logic [1:0] rtr_wm_valid,
    input link_time_t [1:0] rtr_wm_time,
    input link_mask_t rtr_wm_pending,

    // Receiver activity, newest time captures and the timeout register
    input logic [NumLinks-1:0] rx_wm_activity,
    input logic [NumLinks-1:0] rx_wm_capture,
    input age_t [NumLinks-1:0] rx_wm_age,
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

    // Dispatch candidate and its close forecast, tagged like the close result
    input logic st_wm_cand_valid,
    input wm_candidate_t st_wm_cand,
    output logic wm_st_forecast_valid,
    output slice_id_t wm_st_forecast_id,
    output forecast_t wm_st_forecast,

    // Liveness outputs
    output link_mask_t wm_cfg_dead_mask,
    output link_mask_t wm_adm_passed,
    output logic [NumLinks-1:0] wm_mon_timeout
);

  logic local_rst_n;

  // Register the core reset inside the unit
  bw_reset_stage u_reset_stage (
      .clk(clk),
      .rst_n(rst_n),
      .rst_stage_n(local_rst_n)
  );

  localparam int unsigned SilenceW = $clog2(SilenceLimit) + 1;
  localparam int unsigned PendingClearW = $clog2(PendingClearCycles) + 1;
  localparam int unsigned PartW = TimePartW;
  localparam int unsigned ByteW = PartW / 2;
  localparam int unsigned Nibbles = TimeW / 4;
  localparam int unsigned TimeParts = Nibbles / 4;
  localparam int unsigned TimeoutHighW = AgeW - ForecastW;
  localparam int unsigned AgePartW = ForecastW / 2;
  localparam int unsigned GroupSize = 6;
  localparam int unsigned Groups = NumLinks / GroupSize;
  localparam int unsigned Sources = NumLinks + 2 * Groups;
  localparam int unsigned BaseCopies = 4;
  localparam int unsigned SourcesPerBase = Sources / BaseCopies;

  // Forecast widths. Link offsets within 2^17 ticks of the base are kept exactly, which covers
  // the whole window, and anything further away saturates the forecast.
  localparam int unsigned NearW = 18;
  localparam int unsigned LeftW = 20;
  localparam int unsigned LeftHalfW = LeftW / 2;
  localparam int unsigned TreeGroup = 4;
  localparam int unsigned TreeGroups = NumLinks / TreeGroup;
  localparam forecast_t ForecastMax = '1;

  // Smallest tick count whose cycles saturate the forecast
  localparam int unsigned SaturatedCount = (2 ** ForecastW + CyclesPerTick - 1) / CyclesPerTick;
  localparam logic [LeftW-1:0] SaturatedTicks = LeftW'(SaturatedCount);

  // Base slice
  logic oldest_valid_q;
  wm_slice_t oldest_q;
  (* keep *) tick_time_t [BaseCopies-1:0] base_q;
  logic oldest_closed;

  // Rebased forms of one time, as the offset stage registers them
  typedef struct packed {
    logic [1:0] before_pick;
    logic [1:0] beyond_pick;
    logic low_borrow;
    logic [1:0] middle_borrow;
    logic [1:0][1:0] far_ahead_form;
    logic [1:0][1:0] far_behind_form;
    logic [NearW-1:0] near_offset;
  } offset_forms_t;

  // Router lanes, registered at the input with a copy of each time per group of links, and
  // their compares with each link's time
  link_mask_t [1:0] router_hit;
  link_mask_t [1:0] lane_hit_q;
  tick_time_t [1:0][Groups-1:0] lane_time_q;
  logic [1:0][1:0][Groups-1:0] router_after_lane;
  logic [1:0] lane_after_q[NumLinks];

  // Link times
  tick_time_t [NumLinks-1:0] held_time_q;
  logic [NumLinks-1:0] held_seen_q;
  tick_time_t [NumLinks-1:0] link_time;
  logic [NumLinks-1:0] link_seen;
  logic [NumLinks-1:0] link_load;
  tick_time_t [NumLinks-1:0] link_new_time;
  offset_forms_t [NumLinks+2*Groups-1:0] source_forms;
  offset_forms_t [NumLinks-1:0] link_forms;

  // Offset stage
  logic valid_s1;
  slice_id_t id_s1;
  slice_ticks_t ticks_s1;
  link_mask_t mask_s1;
  link_mask_t seen_s1;
  link_mask_t low_borrow_s1;
  logic [1:0] before_pick_s1[NumLinks];
  logic [1:0] beyond_pick_s1[NumLinks];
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

  // Forecast, candidate and window view
  logic cand_valid_q;
  wm_candidate_t cand_q;
  logic fc_valid_s1;
  slice_id_t fc_id_s1;
  link_mask_t fc_mask_s1;
  link_mask_t fc_next_mask_s1;
  logic fc_full_s1;
  logic [NearW-1:0] fc_end_s1;
  logic [NearW-1:0] fc_newest_s1;
  logic [NearW-1:0] fc_depth_ticks_s1;
  logic [1:0] middle_borrow_s1[NumLinks];
  logic [1:0][1:0] far_ahead_form_s1[NumLinks];
  logic [1:0][1:0] far_behind_form_s1[NumLinks];
  logic [NumLinks-1:0] far_ahead_s1;
  logic [NumLinks-1:0] far_behind_s1;
  logic [NearW-1:0] near_offset_s1[NumLinks];

  // Forecast, ticks left per link
  logic fc_valid_s2;
  slice_id_t fc_id_s2;
  link_mask_t fc_mask_s2;
  link_mask_t fc_next_mask_s2;
  logic fc_full_s2;
  link_mask_t fc_seen_s2;
  link_mask_t fc_ahead_s2;
  link_mask_t fc_behind_s2;
  logic signed [LeftW-1:0] end_left_s2[NumLinks];
  logic [LeftHalfW:0] depth_low_s2[NumLinks];
  logic [1:0][LeftHalfW-1:0] depth_high_s2[NumLinks];
  logic signed [LeftW-1:0] depth_left[NumLinks];

  // Forecast, terms per link
  logic fc_valid_s3;
  slice_id_t fc_id_s3;
  link_mask_t fc_mask_s3;
  link_mask_t fc_next_mask_s3;
  logic fc_full_s3;
  link_mask_t fc_seen_s3;
  link_mask_t fc_waiting_s3;
  forecast_t end_cycles_s3[NumLinks];
  forecast_t age_left_s3[NumLinks];
  forecast_t silence_left_s3[NumLinks];
  forecast_t depth_cycles_s3[NumLinks];
  forecast_t link_term[NumLinks];

  // Forecast, reduction trees
  logic fc_valid_s4;
  slice_id_t fc_id_s4;
  logic fc_full_s4;
  forecast_t end_term_s4[NumLinks];
  forecast_t lead_term_s4[NumLinks];
  forecast_t end_groups[TreeGroups][TreeGroup];
  forecast_t lead_groups[TreeGroups][TreeGroup];
  logic fc_valid_s5;
  slice_id_t fc_id_s5;
  logic fc_full_s5;
  forecast_t end_group_s5[TreeGroups];
  forecast_t lead_group_s5[TreeGroups];
  logic fc_valid_s6;
  slice_id_t fc_id_s6;
  logic fc_full_s6;
  forecast_t end_max_s6;
  forecast_t lead_min_s6;
  logic fc_valid_s7;
  slice_id_t fc_id_s7;
  forecast_t forecast_s7;
  logic [TimeW-NearW-1:0] unused_cand_high;

  // Liveness state
  // Registered START, one kept copy per group of links for the link times and one for the counts
  (* keep *) logic [Groups-1:0] time_start_q;
  (* keep *) logic [Groups-1:0] count_start_q;
  age_t age_q[NumLinks];
  logic [SilenceW-1:0] silence_q[NumLinks];
  logic [PendingClearW-1:0] pending_clear_q[NumLinks];
  link_mask_t dead_q;
  link_mask_t dead_set;
  link_mask_t resumed_q;
  link_mask_t readmit;
  link_mask_t timeout_q;

  // Largest of four, from six parallel compares. Ties go to the lower index.
  function automatic forecast_t largest_of_four(forecast_t values[TreeGroup]);
    logic [TreeGroup-1:0] wins;
    forecast_t result;
    for (int i = 0; i < TreeGroup; i++) begin
      wins[i] = 1'b1;
      for (int j = 0; j < TreeGroup; j++) begin
        if ((j < i) && (values[j] >= values[i])) wins[i] = 1'b0;
        if ((j > i) && (values[j] > values[i])) wins[i] = 1'b0;
      end
    end
    result = '0;
    for (int i = 0; i < TreeGroup; i++) begin
      if (wins[i]) result = result | values[i];
    end
    return result;
  endfunction

  // Largest of six, from fifteen parallel compares
  function automatic forecast_t largest_of_six(forecast_t values[TreeGroups]);
    logic [TreeGroups-1:0] wins;
    forecast_t result;
    for (int i = 0; i < TreeGroups; i++) begin
      wins[i] = 1'b1;
      for (int j = 0; j < TreeGroups; j++) begin
        if ((j < i) && (values[j] >= values[i])) wins[i] = 1'b0;
        if ((j > i) && (values[j] > values[i])) wins[i] = 1'b0;
      end
    end
    result = '0;
    for (int i = 0; i < TreeGroups; i++) begin
      if (wins[i]) result = result | values[i];
    end
    return result;
  endfunction

  // Fifteen times a tick count, as 16n - n, saturated. The saturation is decided from the count
  // itself, and the low carry picks the upper half, so neither waits for a 20-bit ripple.
  function automatic forecast_t cycles_of(logic [LeftW-1:0] ticks);
    logic [  LeftHalfW:0] low;
    logic [LeftHalfW-1:0] high_plain;
    logic [LeftHalfW-1:0] high_borrowed;
    low = {1'b0, ticks[LeftHalfW-5:0], 4'b0} - {1'b0, ticks[LeftHalfW-1:0]};
    high_plain = ticks[LeftW-5:LeftHalfW-4] - ticks[LeftW-1:LeftHalfW];
    high_borrowed = ticks[LeftW-5:LeftHalfW-4] + ~ticks[LeftW-1:LeftHalfW];
    return (ticks >= SaturatedTicks) ? ForecastMax :
        {low[LeftHalfW] ? high_borrowed : high_plain, low[LeftHalfW-1:0]};
  endfunction

  // Difference of two 16-bit time parts less a borrow, with the top bit the borrow out. The
  // upper byte is formed for either borrow out of the lower one, to halve the ripple.
  function automatic time_part_t part_difference(logic [PartW-1:0] minuend,
                                                 logic [PartW-1:0] subtrahend, logic borrow);
    logic [ByteW:0] lower;
    logic [ByteW:0] upper_plain;
    logic [ByteW:0] upper_borrowed;
    lower = {1'b0, minuend[ByteW-1:0]} - {1'b0, subtrahend[ByteW-1:0]} - (ByteW + 1)'(borrow);
    upper_plain = {1'b0, minuend[PartW-1:ByteW]} - {1'b0, subtrahend[PartW-1:ByteW]};
    upper_borrowed = {1'b0, minuend[PartW-1:ByteW]} + ~{1'b0, subtrahend[PartW-1:ByteW]};
    return {lower[ByteW] ? upper_borrowed : upper_plain, lower[ByteW-1:0]};
  endfunction

  // Whether a sum of two time parts and a carry equals a value, without a carry chain. Each bit
  // is checked against the carry that the bit below must pass on to give the value.
  function automatic logic sum_equals(logic [PartW-1:0] augend, logic [PartW-1:0] addend,
                                      logic carry, logic [PartW-1:0] target);
    logic [PartW-1:0] needed;
    needed = {
      (augend[PartW-2:0] & addend[PartW-2:0]) |
          ((augend[PartW-2:0] ^ addend[PartW-2:0]) & ~target[PartW-2:0]),
      carry
    };
    return (augend ^ addend ^ target ^ needed) == '0;
  endfunction

  // At or after, from nibble compares merged four at a time. Synthesis builds a plain compare as
  // a ripple, which leaves the link load too little of the cycle.
  function automatic logic time_not_before(tick_time_t value, tick_time_t bound);
    logic [Nibbles-1:0] nibble_after;
    logic [Nibbles-1:0] nibble_equal;
    logic [TimeParts-1:0] part_after;
    logic [TimeParts-1:0] part_equal;
    for (int nibble = 0; nibble < Nibbles; nibble++) begin
      nibble_after[nibble] = value[4*nibble+:4] > bound[4*nibble+:4];
      nibble_equal[nibble] = value[4*nibble+:4] == bound[4*nibble+:4];
    end
    for (int part = 0; part < TimeParts; part++) begin
      part_after[part] = nibble_after[4*part+3] ||
          (nibble_equal[4*part+3] && nibble_after[4*part+2]) ||
          (nibble_equal[4*part+3] && nibble_equal[4*part+2] && nibble_after[4*part+1]) ||
          (nibble_equal[4*part+3] && nibble_equal[4*part+2] && nibble_equal[4*part+1] &&
           nibble_after[4*part]);
      part_equal[part] = &nibble_equal[4*part+:4];
    end
    return part_after[2] || (part_equal[2] && part_after[1]) ||
        (part_equal[2] && part_equal[1] && (part_after[0] || part_equal[0]));
  endfunction

  // Register the oldest open slice
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      oldest_valid_q <= 1'b0;
      oldest_q <= '0;
    end else begin
      oldest_valid_q <= st_wm_oldest_valid && !st_wm_run_start;
      if (st_wm_oldest_valid) begin
        oldest_q <= st_wm_oldest;
      end
    end
  end

  // Copy the base start for each group of rebased times. keep stops synthesis from merging the
  // copies, which split the start's fan-out over the rebase compares.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      base_q <= '0;
    end else if (st_wm_oldest_valid) begin
      base_q <= {BaseCopies{st_wm_oldest.start}};
    end
  end

  // The oldest slice closed when its ID leaves the table's oldest entry
  assign oldest_closed = oldest_valid_q &&
      (!st_wm_oldest_valid || st_wm_oldest.slice_id != oldest_q.slice_id);

  // Register the router's times and the links they name. Each group of links reads its own
  // copy of a lane time, loaded only for a link of that group, to split the fan-out. The run
  // start is applied when the registered lanes are read.
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    for (genvar link = 0; link < NumLinks; link++) begin : g_hit
      assign router_hit[lane][link] = rtr_wm_valid[lane] && rtr_wm_time[lane].link == LinkW'(link);
    end

    always_ff @(posedge clk or negedge local_rst_n) begin
      if (!local_rst_n) begin
        lane_hit_q[lane] <= '0;
      end else begin
        lane_hit_q[lane] <= router_hit[lane];
      end
    end

    for (genvar group = 0; group < Groups; group++) begin : g_group
      always_ff @(posedge clk or negedge local_rst_n) begin
        if (!local_rst_n) begin
          lane_time_q[lane][group] <= '0;
        end else if (router_hit[lane][group*GroupSize+:GroupSize] != '0) begin
          lane_time_q[lane][group] <= rtr_wm_time[lane].tick_time;
        end
      end
    end
  end

  // Compare each router time with both registered lane times, for a link that a lane updates
  for (genvar lane = 0; lane < 2; lane++) begin : g_router_after
    for (genvar other = 0; other < 2; other++) begin : g_other
      for (genvar group = 0; group < Groups; group++) begin : g_group
        assign router_after_lane[lane][other][group] = time_not_before(
            rtr_wm_time[lane].tick_time, lane_time_q[other][group]
        );
      end
    end
  end

  // Keep the latest time of each link. The held time lags the router by the input register, and
  // the registered lanes complete it, so every stage after this one sees the router's time in the
  // cycle after the router sends it. Two lanes never carry the same link.
  for (genvar link = 0; link < NumLinks; link++) begin : g_time
    logic lane0_hit;
    logic lane1_hit;
    logic lane0_later;
    logic lane1_later;
    logic [1:0] router_after_held;
    logic [1:0] router_after;

    assign lane0_hit = lane_hit_q[0][link] && !time_start_q[link/GroupSize];
    assign lane1_hit = lane_hit_q[1][link] && !time_start_q[link/GroupSize];
    assign link_new_time[link] = lane0_hit ? lane_time_q[0][link/GroupSize] :
        lane_time_q[1][link/GroupSize];

    // A lock loss can send a link back in time, so an earlier item is ignored
    assign lane0_later = !held_seen_q[link] || lane_after_q[link][0];
    assign lane1_later = !held_seen_q[link] || lane_after_q[link][1];
    assign link_load[link] = (lane0_hit && lane0_later) || (lane1_hit && lane1_later);
    assign link_time[link] = link_load[link] ? link_new_time[link] : held_time_q[link];
    assign link_seen[link] = !time_start_q[link/GroupSize] &&
        (held_seen_q[link] || lane_hit_q[0][link] || lane_hit_q[1][link]);

    always_ff @(posedge clk or negedge local_rst_n) begin
      if (!local_rst_n) begin
        held_seen_q[link] <= 1'b0;
        held_time_q[link] <= '0;
      end else begin
        held_seen_q[link] <= link_seen[link];
        held_time_q[link] <= link_time[link];
      end
    end

    // Compare the router's times with this link's time a cycle ahead. The link's time is the
    // held time or a registered lane time, so both compares are made and the load picks one.
    // This keeps the compare off the load, which drives every bit of the held time and forms.
    for (genvar lane = 0; lane < 2; lane++) begin : g_after
      assign router_after_held[lane] = time_not_before(
          rtr_wm_time[lane].tick_time, held_time_q[link]
      );
      assign router_after[lane] = !link_load[link] ? router_after_held[lane] :
          lane0_hit ? router_after_lane[lane][0][link/GroupSize] :
          router_after_lane[lane][1][link/GroupSize];
    end

    always_ff @(posedge clk or negedge local_rst_n) begin
      if (!local_rst_n) begin
        lane_after_q[link] <= '0;
      end else begin
        lane_after_q[link] <= router_after;
      end
    end
  end

  // Rebase every held link time and both lane times on the oldest start. The times are kept
  // whole and rebased every cycle, so an update that lands after a base move is measured against
  // the new base. Every flag is formed for both borrows into the high part and both borrows into
  // the middle part, and the borrows only pick among the results, so no flag waits for a 49-bit
  // carry.
  for (genvar source = 0; source < Sources; source++) begin : g_offset
    tick_time_t source_time;
    tick_time_t base;
    time_part_t low_difference;
    time_part_t middle_form[2];
    time_part_t high_form[2];
    logic [1:0] high_any_form;
    logic [1:0] high_all_form;
    logic [1:0][1:0] behind_form;
    logic [1:0][1:0] beyond_form;
    logic [1:0][1:0] far_ahead_form;
    logic [1:0][1:0] far_behind_form;
    logic [1:0] behind_pick;
    logic [1:0] beyond_pick;
    logic [NearW-PartW-1:0] middle_low;

    if (source < NumLinks) begin : g_link
      assign source_time = held_time_q[source];
    end else begin : g_lane
      assign source_time = lane_time_q[(source-NumLinks)/Groups][(source-NumLinks)%Groups];
    end

    assign base = base_q[source/SourcesPerBase];

    // Subtract the base in three parts, the upper two for either borrow
    assign low_difference = part_difference(
        source_time[PartW-1:0], base[PartW-1:0], 1'b0
    );
    for (genvar borrow = 0; borrow < 2; borrow++) begin : g_borrow
      assign middle_form[borrow] = part_difference(
          source_time[2*PartW-1:PartW], base[2*PartW-1:PartW], 1'(borrow)
      );
      assign high_form[borrow] = part_difference(
          source_time[TimeW-1:2*PartW], base[TimeW-1:2*PartW], 1'(borrow)
      );
    end

    // Test the high parts without their carries. A difference is the time plus the inverted
    // base, plus one where no borrow comes in.
    assign high_any_form[0] = source_time[TimeW-1:2*PartW] != base[TimeW-1:2*PartW];
    assign high_any_form[1] = !sum_equals(
        source_time[TimeW-1:2*PartW], ~base[TimeW-1:2*PartW], 1'b0, '0
    );
    assign high_all_form[0] = sum_equals(
        source_time[TimeW-1:2*PartW], ~base[TimeW-1:2*PartW], 1'b1, '1
    );
    assign high_all_form[1] = source_time[TimeW-1:2*PartW] == base[TimeW-1:2*PartW];

    // Form every flag for each middle form and each high form
    for (genvar middle = 0; middle < 2; middle++) begin : g_middle
      logic [3:0] middle_is;
      logic middle_any;
      logic middle_upper_any;
      logic middle_upper_all;

      // Test the middle form for 0, 1, -2 and -1 without its carries
      for (genvar value = 0; value < 4; value++) begin : g_value
        assign middle_is[value] = sum_equals(
            source_time[2*PartW-1:PartW],
            ~base[2*PartW-1:PartW],
            1'(middle == 0),
            PartW'(value < 2 ? value : value - 4)
        );
      end

      assign middle_any = !middle_is[0];
      assign middle_upper_any = !middle_is[0] && !middle_is[1];
      assign middle_upper_all = middle_is[2] || middle_is[3];

      for (genvar high = 0; high < 2; high++) begin : g_high
        assign behind_form[middle][high] = high_form[high][PartW];
        assign beyond_form[middle][high] = high_any_form[high] || middle_any;
        assign far_ahead_form[middle][high] = !high_form[high][PartW] &&
            (high_any_form[high] || middle_upper_any);
        assign far_behind_form[middle][high] = high_form[high][PartW] &&
            (!high_all_form[high] || !middle_upper_all);
      end

      // Pick by the borrow out of this middle form
      assign behind_pick[middle] = behind_form[middle][middle_form[middle][PartW]];
      assign beyond_pick[middle] = beyond_form[middle][middle_form[middle][PartW]];
    end

    assign middle_low = low_difference[PartW] ? middle_form[1][NearW-PartW-1:0] :
        middle_form[0][NearW-PartW-1:0];

    assign source_forms[source] = {
      behind_pick,
      beyond_pick,
      low_difference[PartW],
      middle_form[1][PartW],
      middle_form[0][PartW],
      far_ahead_form,
      far_behind_form,
      middle_low,
      low_difference[PartW-1:0]
    };
  end

  // Take the forms of a lane that updates the link in place of the held time's, and register
  // them. The close flags are kept for both low borrows and that pick is left to the next stage,
  // because the low borrow ends a 16-bit ripple chain.
  for (genvar link = 0; link < NumLinks; link++) begin : g_forms
    logic middle_borrow;

    assign link_forms[link] = !link_load[link] ? source_forms[link] :
        lane_hit_q[0][link] ? source_forms[NumLinks+link/GroupSize] :
        source_forms[NumLinks+Groups+link/GroupSize];

    always_ff @(posedge clk or negedge local_rst_n) begin
      if (!local_rst_n) begin
        seen_s1[link]        <= 1'b0;
        before_pick_s1[link] <= '0;
        beyond_pick_s1[link] <= '0;
        offset_s1[link]      <= '0;
      end else begin
        seen_s1[link]        <= link_seen[link] && !st_wm_run_start;
        before_pick_s1[link] <= link_forms[link].before_pick;
        beyond_pick_s1[link] <= link_forms[link].beyond_pick;
        offset_s1[link]      <= link_forms[link].near_offset[OffsetW-1:0];
      end
    end

    // Keep the offset exactly while it lies within 2^17 ticks of the base, for the forecast.
    // Load only with a valid base, so nothing here depends on a base that was never set. The
    // far flags are kept for every form and picked by both borrows in the next stage, to keep
    // the picks off the ripple chains. The close flags read the same low borrow only with
    // valid_s1, which implies that it loaded.
    always_ff @(posedge clk or negedge local_rst_n) begin
      if (!local_rst_n) begin
        low_borrow_s1[link]      <= 1'b0;
        middle_borrow_s1[link]   <= '0;
        far_ahead_form_s1[link]  <= '0;
        far_behind_form_s1[link] <= '0;
        near_offset_s1[link]     <= '0;
      end else if (oldest_valid_q) begin
        low_borrow_s1[link]      <= link_forms[link].low_borrow;
        middle_borrow_s1[link]   <= link_forms[link].middle_borrow;
        far_ahead_form_s1[link]  <= link_forms[link].far_ahead_form;
        far_behind_form_s1[link] <= link_forms[link].far_behind_form;
        near_offset_s1[link]     <= link_forms[link].near_offset;
      end
    end

    // Pick by the borrows out of the low and middle parts
    assign middle_borrow = middle_borrow_s1[link][low_borrow_s1[link]];
    assign before_s1[link] = before_pick_s1[link][low_borrow_s1[link]];
    assign beyond_s1[link] = beyond_pick_s1[link][low_borrow_s1[link]];
    assign far_ahead_s1[link] = far_ahead_form_s1[link][low_borrow_s1[link]][middle_borrow];
    assign far_behind_s1[link] = far_behind_form_s1[link][low_borrow_s1[link]][middle_borrow];
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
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

  // Compare offsets with the end
  for (genvar link = 0; link < NumLinks; link++) begin : g_passed
    assign passed_d[link] = valid_s1 && seen_s1[link] && !before_s1[link] &&
        (beyond_s1[link] || offset_s1[link] >= OffsetW'(ticks_s1));
  end

  // Dead links leave the minimum as soon as they are declared dead
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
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

  // Reduce by groups
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      valid_s3 <= 1'b0;
      id_s3 <= '0;
      all_ready_s3 <= '0;
      any_live_s3 <= '0;
    end else begin
      valid_s3 <= valid_s2 && !st_wm_run_start;
      id_s3 <= id_s2;
      for (int group = 0; group < Groups; group++) begin
        all_ready_s3[group] <= &ready_s2[group*GroupSize+:GroupSize];
        any_live_s3[group]  <= |live_s2[group*GroupSize+:GroupSize];
      end
    end
  end

  // A slice with no live link is left to the other close reasons
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      close_valid_s4 <= 1'b0;
      close_id_s4 <= '0;
    end else begin
      close_valid_s4 <= valid_s3 && !st_wm_run_start && (&all_ready_s3) && (|any_live_s3);
      close_id_s4 <= id_s3;
    end
  end

  // Register the dispatch candidate
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      cand_valid_q <= 1'b0;
      cand_q <= '0;
    end else begin
      cand_valid_q <= st_wm_cand_valid && !st_wm_run_start;
      if (st_wm_cand_valid) begin
        cand_q <= st_wm_cand;
      end
    end
  end

  // Place the candidate's end, the window's far end and the depth-close distance against the
  // base. Every one lies within 2^17 ticks of it, so low bits are enough.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      fc_valid_s1 <= 1'b0;
      fc_id_s1 <= '0;
      fc_mask_s1 <= '0;
      fc_next_mask_s1 <= '0;
      fc_full_s1 <= 1'b0;
      fc_end_s1 <= '0;
      fc_newest_s1 <= '0;
      fc_depth_ticks_s1 <= '0;
    end else begin
      fc_valid_s1 <= cand_valid_q && oldest_valid_q && !st_wm_run_start;
      fc_id_s1 <= cand_q.slice_id;
      fc_mask_s1 <= cand_q.link_mask;
      fc_next_mask_s1 <= cand_q.next_mask;
      fc_full_s1 <= cand_q.window_full;
      if (cand_valid_q && oldest_valid_q) begin
        fc_end_s1 <= cand_q.start[NearW-1:0] - oldest_q.start[NearW-1:0] + NearW'(cand_q.ticks);
        fc_newest_s1 <= cand_q.newest_end[NearW-1:0] - oldest_q.start[NearW-1:0];
      end

      // Older slices times the candidate's length, by shift and add
      fc_depth_ticks_s1 <= (cand_q.older[0] ? NearW'(cand_q.ticks) : '0) +
          (cand_q.older[1] ? NearW'({cand_q.ticks, 1'b0}) : '0) +
          (cand_q.older[2] ? NearW'({cand_q.ticks, 2'b0}) : '0) +
          (cand_q.older[3] ? NearW'({cand_q.ticks, 3'b0}) : '0);
    end
  end

  assign unused_cand_high = cand_q.start[TimeW-1:NearW] ^ cand_q.newest_end[TimeW-1:NearW] ^
      (TimeW - NearW)'(cand_q.older[DepthW-1]);

  // Ticks left per link
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      fc_valid_s2 <= 1'b0;
      fc_id_s2 <= '0;
      fc_mask_s2 <= '0;
      fc_next_mask_s2 <= '0;
      fc_full_s2 <= 1'b0;
      fc_seen_s2 <= '0;
      fc_ahead_s2 <= '0;
      fc_behind_s2 <= '0;
    end else begin
      fc_valid_s2 <= fc_valid_s1 && !st_wm_run_start;
      fc_id_s2 <= fc_id_s1;
      fc_mask_s2 <= fc_mask_s1;
      fc_next_mask_s2 <= fc_next_mask_s1;
      fc_full_s2 <= fc_full_s1;
      fc_seen_s2 <= seen_s1;
      fc_ahead_s2 <= far_ahead_s1;
      fc_behind_s2 <= far_behind_s1;
    end
  end

  for (genvar link = 0; link < NumLinks; link++) begin : g_left
    logic [LeftW-1:0] end_wide;
    logic [LeftW-1:0] offset_wide;
    logic [LeftHalfW:0] end_low;
    logic [LeftHalfW-1:0] end_high_plain;
    logic [LeftHalfW-1:0] end_high_carry;
    logic [LeftW-1:0] newest_wide;
    logic [LeftW-1:0] depth_wide;
    logic [LeftW-1:0] depth_sum;
    logic [LeftW-1:0] depth_carry;
    logic [LeftHalfW:0] depth_low;
    logic [LeftHalfW-1:0] depth_high_plain;
    logic [LeftHalfW-1:0] depth_high_carry;

    // Subtract the end in two halves and let the low carry pick the upper one, because a single
    // 20-bit subtract is built as a ripple chain
    assign end_wide = LeftW'(fc_end_s1);
    assign offset_wide = {{(LeftW - NearW) {near_offset_s1[link][NearW-1]}}, near_offset_s1[link]};
    assign end_low = {1'b0, end_wide[LeftHalfW-1:0]} + {1'b0, ~offset_wide[LeftHalfW-1:0]} + 1'b1;
    assign end_high_plain = end_wide[LeftW-1:LeftHalfW] + ~offset_wide[LeftW-1:LeftHalfW];
    assign end_high_carry = end_wide[LeftW-1:LeftHalfW] + ~offset_wide[LeftW-1:LeftHalfW] + 1'b1;

    // Reduce the newest end, the older slices and the offset to two terms first, then add them
    // in the same two halves. Both upper halves are registered and the low carry picks one in the
    // next stage, because synthesis rebuilds a pick in the same stage as one ripple.
    assign newest_wide = LeftW'(fc_newest_s1);
    assign depth_wide = LeftW'(fc_depth_ticks_s1);
    assign depth_sum = newest_wide ^ depth_wide ^ ~offset_wide;
    assign depth_carry = {
      (newest_wide[LeftW-2:0] & depth_wide[LeftW-2:0]) |
          (newest_wide[LeftW-2:0] & ~offset_wide[LeftW-2:0]) |
          (depth_wide[LeftW-2:0] & ~offset_wide[LeftW-2:0]),
      1'b0
    };
    assign depth_low = {1'b0, depth_sum[LeftHalfW-1:0]} + {1'b0, depth_carry[LeftHalfW-1:0]} + 1'b1;
    assign depth_high_plain = depth_sum[LeftW-1:LeftHalfW] + depth_carry[LeftW-1:LeftHalfW];
    assign depth_high_carry = depth_sum[LeftW-1:LeftHalfW] + depth_carry[LeftW-1:LeftHalfW] + 1'b1;

    always_ff @(posedge clk or negedge local_rst_n) begin
      if (!local_rst_n) begin
        end_left_s2[link]   <= '0;
        depth_low_s2[link]  <= '0;
        depth_high_s2[link] <= '0;
      end else begin
        end_left_s2[link] <= {
          end_low[LeftHalfW] ? end_high_carry : end_high_plain, end_low[LeftHalfW-1:0]
        };
        depth_low_s2[link]  <= depth_low;
        depth_high_s2[link] <= {depth_high_carry, depth_high_plain};
      end
    end

    assign depth_left[link] = {
      depth_high_s2[link][depth_low_s2[link][LeftHalfW]], depth_low_s2[link][LeftHalfW-1:0]
    };
  end

  // Form each link's cycles to the end, cycles of silence left and cycles to the depth close. A
  // link with no item yet is taken as far behind, and one far behind saturates its term.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      fc_valid_s3 <= 1'b0;
      fc_id_s3 <= '0;
      fc_mask_s3 <= '0;
      fc_next_mask_s3 <= '0;
      fc_full_s3 <= 1'b0;
      fc_seen_s3 <= '0;
      fc_waiting_s3 <= '0;
    end else begin
      fc_valid_s3 <= fc_valid_s2 && !st_wm_run_start;
      fc_id_s3 <= fc_id_s2;
      fc_mask_s3 <= fc_mask_s2;
      fc_next_mask_s3 <= fc_next_mask_s2;
      fc_full_s3 <= fc_full_s2;
      fc_seen_s3 <= fc_seen_s2;
      for (int link = 0; link < NumLinks; link++) begin
        fc_waiting_s3[link] <= !fc_seen_s2[link] || fc_behind_s2[link] ||
            (!fc_ahead_s2[link] && (end_left_s2[link] > 0));
      end
    end
  end

  // The age left is LINK_TIMEOUT minus the age, clamped at zero and saturated. Only its low
  // 20 bits are subtracted, in two 10-bit parts with the upper one formed for either borrow.
  // The upper 12 bits are compared beside that subtract, and the compares with its borrow
  // decide the clamp and the saturation.
  for (genvar link = 0; link < NumLinks; link++) begin : g_terms
    logic [AgePartW:0] age_left_bottom;
    logic [AgePartW:0] age_left_top;
    logic [AgePartW:0] age_left_top_dec;
    logic [AgePartW:0] age_left_top_picked;
    logic [ForecastW:0] age_left_low;
    logic [TimeoutHighW-1:0] timeout_high;
    logic [TimeoutHighW-1:0] age_high;
    logic high_below;
    logic high_equal;
    logic high_one_above;
    logic age_clamp;
    logic age_saturate;

    assign age_left_bottom = {1'b0, cfg_wm_link_timeout[AgePartW-1:0]} -
        {1'b0, age_q[link][AgePartW-1:0]};
    assign age_left_top = {1'b0, cfg_wm_link_timeout[ForecastW-1:AgePartW]} -
        {1'b0, age_q[link][ForecastW-1:AgePartW]};
    assign age_left_top_dec = {1'b0, cfg_wm_link_timeout[ForecastW-1:AgePartW]} +
        ~{1'b0, age_q[link][ForecastW-1:AgePartW]};
    assign age_left_top_picked = age_left_bottom[AgePartW] ? age_left_top_dec : age_left_top;
    assign age_left_low = {age_left_top_picked, age_left_bottom[AgePartW-1:0]};
    assign timeout_high = cfg_wm_link_timeout[AgeW-1:ForecastW];
    assign age_high = age_q[link][AgeW-1:ForecastW];
    assign high_below = timeout_high < age_high;
    assign high_equal = timeout_high == age_high;
    assign high_one_above = timeout_high == age_high + 1'b1;
    assign age_clamp = high_below || (high_equal && age_left_low[ForecastW]);
    assign age_saturate = !high_below && !high_equal &&
        !(high_one_above && age_left_low[ForecastW]);

    always_ff @(posedge clk or negedge local_rst_n) begin
      if (!local_rst_n) begin
        end_cycles_s3[link]   <= '0;
        age_left_s3[link]     <= '0;
        silence_left_s3[link] <= '0;
        depth_cycles_s3[link] <= '0;
      end else begin
        if (!fc_seen_s2[link] || fc_behind_s2[link]) begin
          end_cycles_s3[link] <= ForecastMax;
        end else begin
          end_cycles_s3[link] <= cycles_of(end_left_s2[link]);
        end

        if (age_clamp) begin
          age_left_s3[link] <= '0;
        end else if (age_saturate) begin
          age_left_s3[link] <= ForecastMax;
        end else begin
          age_left_s3[link] <= age_left_low[ForecastW-1:0];
        end
        silence_left_s3[link] <= ForecastW'(SilenceLimit) - ForecastW'(silence_q[link]);

        if (fc_ahead_s2[link] || (depth_left[link] <= 0)) begin
          depth_cycles_s3[link] <= '0;
        end else if (fc_behind_s2[link]) begin
          depth_cycles_s3[link] <= ForecastMax;
        end else begin
          depth_cycles_s3[link] <= cycles_of(depth_left[link]);
        end
      end
    end
  end

  // Take the smaller of the cycles to the end and the cycles until the link would be dead,
  // which is the larger of the age and silence terms. The three compares run side by side.
  for (genvar link = 0; link < NumLinks; link++) begin : g_link_term
    logic end_below_age;
    logic end_below_silence;
    logic age_below_silence;

    assign end_below_age = end_cycles_s3[link] < age_left_s3[link];
    assign end_below_silence = end_cycles_s3[link] < silence_left_s3[link];
    assign age_below_silence = age_left_s3[link] < silence_left_s3[link];
    assign link_term[link] = (end_below_age || end_below_silence) ? end_cycles_s3[link] :
        age_below_silence ? silence_left_s3[link] : age_left_s3[link];
  end

  // Keep the terms of the links that count. The depth term is held as its complement, so the
  // same largest-value tree finds the leading link.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      fc_valid_s4 <= 1'b0;
      fc_id_s4 <= '0;
      fc_full_s4 <= 1'b0;
      for (int link = 0; link < NumLinks; link++) begin
        end_term_s4[link]  <= '0;
        lead_term_s4[link] <= '0;
      end
    end else begin
      fc_valid_s4 <= fc_valid_s3 && !st_wm_run_start;
      fc_id_s4 <= fc_id_s3;
      fc_full_s4 <= fc_full_s3;
      for (int link = 0; link < NumLinks; link++) begin
        if (fc_mask_s3[link] && !dead_q[link] && fc_waiting_s3[link]) begin
          end_term_s4[link] <= link_term[link];
        end else begin
          end_term_s4[link] <= '0;
        end
        if (fc_next_mask_s3[link] && !dead_q[link] && fc_seen_s3[link]) begin
          lead_term_s4[link] <= ~depth_cycles_s3[link];
        end else begin
          lead_term_s4[link] <= '0;
        end
      end
    end
  end

  // Reduce the forecast terms
  always_comb begin
    for (int group = 0; group < TreeGroups; group++) begin
      for (int member = 0; member < TreeGroup; member++) begin
        end_groups[group][member]  = end_term_s4[group*TreeGroup+member];
        lead_groups[group][member] = lead_term_s4[group*TreeGroup+member];
      end
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      fc_valid_s5 <= 1'b0;
      fc_id_s5 <= '0;
      fc_full_s5 <= 1'b0;
      for (int group = 0; group < TreeGroups; group++) begin
        end_group_s5[group]  <= '0;
        lead_group_s5[group] <= '0;
      end
    end else begin
      fc_valid_s5 <= fc_valid_s4 && !st_wm_run_start;
      fc_id_s5 <= fc_id_s4;
      fc_full_s5 <= fc_full_s4;
      for (int group = 0; group < TreeGroups; group++) begin
        end_group_s5[group]  <= largest_of_four(end_groups[group]);
        lead_group_s5[group] <= largest_of_four(lead_groups[group]);
      end
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      fc_valid_s6 <= 1'b0;
      fc_id_s6 <= '0;
      fc_full_s6 <= 1'b0;
      end_max_s6 <= '0;
      lead_min_s6 <= '0;
    end else begin
      fc_valid_s6 <= fc_valid_s5 && !st_wm_run_start;
      fc_id_s6 <= fc_id_s5;
      fc_full_s6 <= fc_full_s5;
      end_max_s6 <= largest_of_six(end_group_s5);
      lead_min_s6 <= ~largest_of_six(lead_group_s5);
    end
  end

  // The depth term counts only while the window is full
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      fc_valid_s7 <= 1'b0;
      fc_id_s7 <= '0;
      forecast_s7 <= '0;
    end else begin
      fc_valid_s7 <= fc_valid_s6 && !st_wm_run_start;
      fc_id_s7 <= fc_id_s6;
      if (fc_full_s6 && (lead_min_s6 < end_max_s6)) begin
        forecast_s7 <= lead_min_s6;
      end else begin
        forecast_s7 <= end_max_s6;
      end
    end
  end

  // Hold age, silence and pending-clear counts at zero for the cycle after START too, so the run
  // start counts as a word, a capture and a pending item of that cycle
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      time_start_q <= '0;
      count_start_q <= '0;
    end else begin
      time_start_q <= {Groups{st_wm_run_start}};
      count_start_q <= {Groups{st_wm_run_start}};
    end
  end

  // Count age and silence
  for (genvar link = 0; link < NumLinks; link++) begin : g_age
    logic [AgeW/2-1:0] age_high_next;
    age_t age_next;

    // Step the upper half beside the lower one, to keep the carry off the age path
    assign age_high_next = (&age_q[link][AgeW/2-1:0]) ? age_q[link][AgeW-1:AgeW/2] + 1'b1 :
        age_q[link][AgeW-1:AgeW/2];
    assign age_next = {age_high_next, age_q[link][AgeW/2-1:0] + 1'b1};

    always_ff @(posedge clk or negedge local_rst_n) begin
      if (!local_rst_n) begin
        age_q[link] <= '0;
      end else if (st_wm_run_start || count_start_q[link/GroupSize]) begin
        age_q[link] <= '0;
      end else if (rx_wm_capture[link]) begin
        age_q[link] <= rx_wm_age[link];
      end else if (age_q[link] != '1) begin
        age_q[link] <= age_next;
      end
    end

    always_ff @(posedge clk or negedge local_rst_n) begin
      if (!local_rst_n) begin
        silence_q[link] <= '0;
      end else if (st_wm_run_start || count_start_q[link/GroupSize] || rx_wm_activity[link]) begin
        silence_q[link] <= '0;
      end else if (!silence_q[link][SilenceW-1]) begin
        silence_q[link] <= silence_q[link] + 1'b1;
      end
    end

    // Count the cycles since the link last had an item waiting for the router's grant
    always_ff @(posedge clk or negedge local_rst_n) begin
      if (!local_rst_n) begin
        pending_clear_q[link] <= '0;
      end else if (st_wm_run_start || count_start_q[link/GroupSize] || rtr_wm_pending[link]) begin
        pending_clear_q[link] <= '0;
      end else if (!pending_clear_q[link][PendingClearW-1]) begin
        pending_clear_q[link] <= pending_clear_q[link] + 1'b1;
      end
    end

    assign dead_set[link] = st_wm_running && !dead_q[link] &&
        age_q[link] >= cfg_wm_link_timeout && silence_q[link][SilenceW-1] &&
        pending_clear_q[link][PendingClearW-1];
  end

  // Readmit resumed links
  assign readmit = oldest_closed ? (dead_q & resumed_q) : '0;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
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

  // Drive outputs
  assign wm_st_close_valid = close_valid_s4;
  assign wm_st_close_id = close_id_s4;
  assign wm_st_dead_mask = dead_q;
  assign wm_cfg_dead_mask = dead_q;
  assign wm_adm_passed = passed_s2;
  assign wm_mon_timeout = timeout_q;
  assign wm_st_forecast_valid = fc_valid_s7;
  assign wm_st_forecast_id = fc_id_s7;
  assign wm_st_forecast = forecast_s7;

endmodule
