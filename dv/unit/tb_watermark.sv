// Watermark tracker unit test

`timescale 1ns / 1ps

module tb_watermark;
  import bw_pkg::*;

  localparam real ClockPeriod = 1.667;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned HistoryDepth = 8;
  localparam int unsigned CloseLatency = 5;
  localparam int unsigned DeadLatency = 3;
  localparam int unsigned PassedLatency = 3;
  // Forecast ages: candidate and base 8 cycles back, link times 7, ages and silence counts 5,
  // dead links 4
  localparam int unsigned ForecastCandAge = 8;
  localparam int unsigned ForecastTimeAge = 7;
  localparam int unsigned ForecastSilenceAge = 5;
  localparam int unsigned ForecastDeadAge = 4;
  localparam longint unsigned ForecastSaturated = 64'd1_048_575;
  localparam longint unsigned AgeMax = 64'hFFFF_FFFF;
  localparam longint unsigned Silence = 1024;
  // A link also needs 8 cycles with no item ahead of the router's grant. The router's flag
  // trails its head register by a cycle, so a death comes 10 cycles after the flag's last cycle.
  localparam longint unsigned PendingClear = 8;
  localparam int unsigned PendingDeadCycles = 10;
  // A capture reaches the tracker nine cycles after its word and carries the lag plus eight
  localparam int unsigned CaptureCycles = 9;
  localparam longint unsigned CaptureAgeOffset = 8;
  localparam tick_time_t TimeOrigin = 48'h0000_3A00_0000;

  // One cycle of the model's view: inputs, and the state they act on
  typedef struct {
    bit run_start;
    bit oldest_valid;
    wm_slice_t oldest;
    link_mask_t dead;
    bit seen[NumLinks];
    longint unsigned link_time[NumLinks];
    longint unsigned age[NumLinks];
    longint unsigned silence[NumLinks];
    longint unsigned timeout;
    bit cand_valid;
    wm_candidate_t cand;
  } history_t;

  // An open slice of the slice table stub
  typedef struct packed {
    slice_id_t slice_id;
    tick_time_t start;
    slice_ticks_t ticks;
    link_mask_t link_mask;
  } open_slice_t;

  logic clk;
  logic rst_n;

  // Device ports
  logic [1:0] rtr_wm_valid;
  link_time_t [1:0] rtr_wm_time;
  link_mask_t rtr_wm_pending;
  logic [NumLinks-1:0] rx_wm_activity;
  logic [NumLinks-1:0] rx_wm_capture;
  age_t [NumLinks-1:0] rx_wm_age;
  logic [31:0] cfg_wm_link_timeout;
  logic st_wm_run_start;
  logic st_wm_running;
  logic st_wm_oldest_valid;
  wm_slice_t st_wm_oldest;
  logic wm_st_close_valid;
  slice_id_t wm_st_close_id;
  link_mask_t wm_st_dead_mask;
  link_mask_t wm_cfg_dead_mask;
  link_mask_t wm_adm_passed;
  logic [NumLinks-1:0] wm_mon_timeout;
  logic st_wm_cand_valid;
  wm_candidate_t st_wm_cand;
  logic wm_st_forecast_valid;
  slice_id_t wm_st_forecast_id;
  forecast_t wm_st_forecast;

  // Model state
  history_t history[$];
  bit seen[NumLinks];
  longint unsigned link_time[NumLinks];
  longint unsigned age[NumLinks];
  longint unsigned silence[NumLinks];
  longint unsigned pending_clear[NumLinks];
  bit start_held;
  link_mask_t dead;
  link_mask_t resumed;
  link_mask_t timeout_pulse;
  int unsigned cycles_since_reset;
  int unsigned edges_since_reset;

  // Slice table stub
  open_slice_t open_slices[$];
  slice_id_t next_id;
  tick_time_t next_start;
  int unsigned depth;
  int unsigned close_percent;
  int unsigned force_permille;
  slice_ticks_t ticks_min;
  slice_ticks_t ticks_max;
  link_mask_t mask_choice;
  bit table_auto;
  bit request_close;
  bit request_start;
  bit running;

  // Traffic
  bit traffic_on;
  link_mask_t silent_links;
  longint unsigned lead[NumLinks];
  int unsigned update_percent;
  int unsigned activity_percent;
  int unsigned backward_permille;
  bit request_time_valid[2];
  link_time_t request_time[2];
  link_mask_t request_activity;
  link_mask_t alive_links;
  link_mask_t request_capture;
  age_t request_age[NumLinks];
  int unsigned capture_permille;
  longint unsigned age_ceiling;
  int unsigned start_cycle;
  int unsigned dead_cycle[NumLinks];

  // Links with an item ahead of the router's grant: held, for one cycle, and in random traffic
  link_mask_t pending_links;
  link_mask_t request_pending;
  int unsigned pending_percent;
  link_mask_t pending_runs;
  int unsigned last_pending_cycle[NumLinks];

  // Results
  int unsigned errors;
  int unsigned checks;
  int unsigned watermark_closes;
  int unsigned forced_closes;
  int unsigned timeouts_seen;
  int unsigned readmissions;
  int unsigned pending_deaths;
  int unsigned forecasts_checked;
  int unsigned forecast_from_end;
  int unsigned forecast_from_silence;
  int unsigned forecast_from_depth;
  int unsigned forecast_zero;
  int unsigned cycle;

  // Candidate choice of the slice table stub
  bit cand_auto;
  int unsigned cand_pick;
  link_mask_t cand_next_mask;
  bit cand_full;
  string last_term;
  string test_name;

  bw_watermark u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rtr_wm_valid(rtr_wm_valid),
      .rtr_wm_time(rtr_wm_time),
      .rtr_wm_pending(rtr_wm_pending),
      .rx_wm_activity(rx_wm_activity),
      .rx_wm_capture(rx_wm_capture),
      .rx_wm_age(rx_wm_age),
      .cfg_wm_link_timeout(cfg_wm_link_timeout),
      .st_wm_run_start(st_wm_run_start),
      .st_wm_running(st_wm_running),
      .st_wm_oldest_valid(st_wm_oldest_valid),
      .st_wm_oldest(st_wm_oldest),
      .wm_st_close_valid(wm_st_close_valid),
      .wm_st_close_id(wm_st_close_id),
      .wm_st_dead_mask(wm_st_dead_mask),
      .wm_cfg_dead_mask(wm_cfg_dead_mask),
      .wm_adm_passed(wm_adm_passed),
      .wm_mon_timeout(wm_mon_timeout),
      .st_wm_cand_valid(st_wm_cand_valid),
      .st_wm_cand(st_wm_cand),
      .wm_st_forecast_valid(wm_st_forecast_valid),
      .wm_st_forecast_id(wm_st_forecast_id),
      .wm_st_forecast(wm_st_forecast)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  // Reporting
  function automatic void fail(string message);
    errors++;
    $error("%s: %s (cycle %0d)", test_name, message, cycle);
  endfunction

  function automatic void expect_equal(string what, longint unsigned actual,
                                       longint unsigned expected);
    checks++;
    if (actual != expected) begin
      fail($sformatf("%s is 0x%0h, expected 0x%0h", what, actual, expected));
    end
  endfunction

  // Model

  function automatic void reset_model();
    history_t empty;
    empty.run_start = 1'b0;
    empty.oldest_valid = 1'b0;
    empty.oldest = '0;
    empty.dead = '0;
    empty.timeout = 0;
    empty.cand_valid = 1'b0;
    empty.cand = '0;
    for (int link = 0; link < NumLinks; link++) begin
      seen[link] = 1'b0;
      link_time[link] = 0;
      age[link] = 0;
      silence[link] = 0;
      pending_clear[link] = 0;
      empty.seen[link] = 1'b0;
      empty.link_time[link] = 0;
      empty.age[link] = 0;
      empty.silence[link] = 0;
    end
    history.delete();
    repeat (HistoryDepth) history.push_front(empty);
    dead = '0;
    resumed = '0;
    timeout_pulse = '0;
    start_held = 1'b0;
    cycles_since_reset = 0;
  endfunction

  // A link is dead when its age has reached the timeout, its silence the limit, and no item of it
  // has been ahead of the router's grant for the last 8 cycles
  function automatic bit expired(int link, longint unsigned timeout);
    return age[link] >= timeout && silence[link] >= Silence && pending_clear[link] >= PendingClear;
  endfunction

  // A link has passed a slice when it has an item and its time is at or after the end
  function automatic bit has_passed(history_t times, int link, wm_slice_t slice);
    return times.seen[link] &&
        times.link_time[link] >= longint'(slice.start) + longint'(slice.ticks);
  endfunction

  // History of k cycles ago, taken before this cycle is added
  function automatic history_t ago(int unsigned cycles);
    return history[cycles-1];
  endfunction

  function automatic bit run_start_within(int unsigned newest, int unsigned oldest);
    for (int back = newest; back <= oldest; back++) begin
      if (ago(back).run_start) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic longint unsigned saturate(longint signed value);
    if (value < 0) return 0;
    if (value > longint'(ForecastSaturated)) return ForecastSaturated;
    return value;
  endfunction

  // Close forecast from the rule: the larger over the waiting live links of the candidate's
  // mask of the cycles to its end or, if fewer, the cycles until the link would be dead (the
  // larger of the age and silence terms), and, while the window is full,
  // the smaller of that and the cycles the leading link needs to force depth closes up to it
  function automatic void check_forecast();
    history_t view;
    history_t times;
    history_t silence;
    wm_candidate_t cand;
    bit valid_expected;
    longint signed cand_end;
    longint signed depth_end;
    longint unsigned end_term;
    longint unsigned depth_term;
    longint unsigned expected;
    link_mask_t dead_now;
    bit any_lead;
    longint signed lead;
    string term;

    view = ago(ForecastCandAge);
    times = ago(ForecastTimeAge);
    cand = view.cand;
    valid_expected = view.cand_valid && view.oldest_valid && !run_start_within(1, ForecastCandAge);
    expect_equal("forecast valid", wm_st_forecast_valid, valid_expected);
    if (!(valid_expected && wm_st_forecast_valid)) return;
    expect_equal("forecast ID", wm_st_forecast_id, cand.slice_id);

    silence = ago(ForecastSilenceAge);
    dead_now = ago(ForecastDeadAge).dead;
    cand_end = longint'(cand.start) + longint'(cand.ticks);
    end_term = 0;
    term = "zero";
    for (int link = 0; link < NumLinks; link++) begin
      longint unsigned link_term;
      longint unsigned age_left;
      longint unsigned silence_left;
      if (!cand.link_mask[link] || dead_now[link]) continue;
      if (times.seen[link] && longint'(times.link_time[link]) >= cand_end) continue;
      age_left = saturate(longint'(silence.timeout) - longint'(silence.age[link]));
      silence_left = Silence - silence.silence[link];
      link_term = (age_left > silence_left) ? age_left : silence_left;
      if (times.seen[link]) begin
        longint unsigned to_end;
        to_end = saturate(15 * (cand_end - longint'(times.link_time[link])));
        if (to_end < link_term) link_term = to_end;
      end
      if (link_term > end_term) begin
        end_term = link_term;
        term = (times.seen[link] && saturate(15 * (cand_end - longint'(times.link_time[link]))) <=
                link_term) ? "end" : "silence";
      end
    end

    expected = end_term;
    if (cand.window_full) begin
      any_lead = 1'b0;
      lead = 0;
      for (int link = 0; link < NumLinks; link++) begin
        if (cand.next_mask[link] && !dead_now[link] && times.seen[link]) begin
          if (!any_lead || longint'(times.link_time[link]) > lead) begin
            lead = longint'(times.link_time[link]);
          end
          any_lead = 1'b1;
        end
      end
      if (any_lead) begin
        depth_end  = longint'(cand.newest_end) + longint'(cand.older) * longint'(cand.ticks);
        depth_term = saturate(15 * (depth_end - lead));
        if (depth_term < expected) begin
          expected = depth_term;
          term = "depth";
        end
      end
    end
    expect_equal("forecast", wm_st_forecast, expected);
    forecasts_checked++;
    last_term = term;
    if (expected == 0) forecast_zero++;
    else if (term == "end") forecast_from_end++;
    else if (term == "silence") forecast_from_silence++;
    else if (term == "depth") forecast_from_depth++;
  endfunction

  // Predict this cycle's outputs
  function automatic void check_outputs();
    bit close_expected;
    link_mask_t live;
    link_mask_t passed_expected;
    wm_slice_t slice;

    // Close result from the slice five cycles ago, link times four ago and the dead mask
    // three ago
    slice = ago(CloseLatency).oldest;
    live = slice.link_mask & ~ago(DeadLatency).dead;
    close_expected = ago(CloseLatency).oldest_valid && !run_start_within(1, CloseLatency) &&
        live != '0;
    for (int link = 0; link < NumLinks; link++) begin
      if (live[link] && !has_passed(ago(CloseLatency - 1), link, slice)) close_expected = 1'b0;
    end
    expect_equal("close valid", wm_st_close_valid, close_expected);
    if (close_expected && wm_st_close_valid)
      expect_equal("close ID", wm_st_close_id, slice.slice_id);

    // Passed links from the slice three cycles ago and link times two ago
    passed_expected = '0;
    slice = ago(PassedLatency).oldest;
    if (ago(PassedLatency).oldest_valid && !run_start_within(2, PassedLatency)) begin
      for (int link = 0; link < NumLinks; link++) begin
        passed_expected[link] = has_passed(ago(PassedLatency - 1), link, slice);
      end
    end
    expect_equal("passed links", wm_adm_passed, passed_expected);

    expect_equal("dead links", wm_cfg_dead_mask, dead);
    expect_equal("record dead links", wm_st_dead_mask, dead);
    expect_equal("timeout pulses", wm_mon_timeout, timeout_pulse);
    if (wm_st_close_valid) watermark_closes++;
    timeouts_seen += $countones(wm_mon_timeout);
    check_forecast();
  endfunction

  // Apply this cycle's inputs to the model state of the next cycle
  function automatic void step_model();
    history_t now;
    bit oldest_closed;
    link_mask_t dead_set;
    link_mask_t readmit;

    now.run_start = st_wm_run_start;
    now.oldest_valid = st_wm_oldest_valid;
    now.oldest = st_wm_oldest;
    now.dead = dead;
    now.timeout = cfg_wm_link_timeout;
    now.cand_valid = st_wm_cand_valid;
    now.cand = st_wm_cand;
    for (int link = 0; link < NumLinks; link++) begin
      now.seen[link] = seen[link];
      now.link_time[link] = link_time[link];
      now.age[link] = age[link];
      now.silence[link] = silence[link];
    end
    history.push_front(now);
    void'(history.pop_back());

    // The oldest slice closed when last cycle's valid slice is gone or replaced
    oldest_closed = history[1].oldest_valid && !history[1].run_start &&
        (!now.oldest_valid || now.oldest.slice_id != history[1].oldest.slice_id);

    for (int link = 0; link < NumLinks; link++) begin
      dead_set[link] = st_wm_running && !dead[link] && expired(link, cfg_wm_link_timeout);
    end
    readmit = oldest_closed ? (dead & resumed) : '0;
    readmissions += $countones(readmit);

    if (st_wm_run_start) begin
      dead = '0;
      resumed = '0;
      timeout_pulse = '0;
    end else begin
      resumed = (dead | dead_set) & (resumed | rx_wm_activity) & ~readmit;
      dead = (dead | dead_set) & ~readmit;
      timeout_pulse = dead_set;
    end

    // START and the cycle after it count as a word and a capture with no lag
    for (int link = 0; link < NumLinks; link++) begin
      if (st_wm_run_start || start_held) age[link] = 0;
      else if (rx_wm_capture[link]) age[link] = rx_wm_age[link];
      else if (age[link] < AgeMax) age[link]++;
      if (st_wm_run_start || start_held || rx_wm_activity[link]) silence[link] = 0;
      else if (silence[link] < Silence) silence[link]++;
      if (st_wm_run_start || start_held || rtr_wm_pending[link]) pending_clear[link] = 0;
      else if (pending_clear[link] < PendingClear) pending_clear[link]++;
    end
    start_held = st_wm_run_start;

    if (st_wm_run_start) begin
      for (int link = 0; link < NumLinks; link++) seen[link] = 1'b0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (rtr_wm_valid[lane]) begin
          int link = int'(rtr_wm_time[lane].link);
          if (!seen[link] || longint'(rtr_wm_time[lane].tick_time) >= link_time[link]) begin
            seen[link] = 1'b1;
            link_time[link] = rtr_wm_time[lane].tick_time;
          end
        end
      end
    end
    cycles_since_reset++;
  endfunction

  // Hold the model in reset until the unit's own reset stage has let go
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      edges_since_reset = 0;
    end else if (edges_since_reset <= ResetStages) begin
      edges_since_reset++;
    end
    if (edges_since_reset <= ResetStages) begin
      reset_model();
    end else begin
      check_outputs();
      step_model();
    end
  end

  // Slice table stub and traffic, driven at the falling edge

  function automatic open_slice_t make_slice();
    open_slice_t slice;
    slice.slice_id = next_id;
    slice.start = next_start;
    slice.ticks = slice_ticks_t'($urandom_range(ticks_min, ticks_max));
    slice.link_mask = mask_choice;
    next_id++;
    next_start = next_start + tick_time_t'(slice.ticks);
    return slice;
  endfunction

  function automatic tick_time_t oldest_end();
    if (open_slices.size() == 0) return next_start;
    return open_slices[0].start + tick_time_t'(open_slices[0].ticks);
  endfunction

  function automatic void table_step();
    bit close_now;
    st_wm_run_start = 1'b0;
    if (request_start) begin
      request_start = 1'b0;
      st_wm_run_start = 1'b1;
      start_cycle = cycle;
      st_wm_running = running;
      st_wm_oldest_valid = 1'b0;
      running = 1'b1;
      open_slices.delete();
      return;
    end
    close_now = 1'b0;
    if (open_slices.size() != 0) begin
      if (request_close) close_now = 1'b1;
      if (table_auto && wm_st_close_valid && wm_st_close_id == open_slices[0].slice_id &&
          $urandom_range(
              0, 99
          ) < close_percent) begin
        close_now = 1'b1;
      end
      if (table_auto && $urandom_range(0, 999) < force_permille) begin
        close_now = 1'b1;
        forced_closes++;
      end
    end
    request_close = 1'b0;
    if (close_now) void'(open_slices.pop_front());
    if (running && open_slices.size() < depth) begin
      open_slices.push_back(make_slice());
    end
    st_wm_running = running;
    st_wm_oldest_valid = open_slices.size() != 0;
    st_wm_oldest = '0;
    if (open_slices.size() != 0) begin
      st_wm_oldest.slice_id = open_slices[0].slice_id;
      st_wm_oldest.start = open_slices[0].start;
      st_wm_oldest.ticks = open_slices[0].ticks;
      st_wm_oldest.link_mask = open_slices[0].link_mask;
    end
    drive_candidate();
  endfunction

  // Offer one of the open slices as the dispatch candidate, with the window's far side
  function automatic void drive_candidate();
    int unsigned pick;
    st_wm_cand_valid = 1'b0;
    st_wm_cand = '0;
    if (open_slices.size() == 0) return;
    if (cand_auto) begin
      if ($urandom_range(0, 99) < 3) cand_pick = $urandom_range(0, open_slices.size() - 1);
      if ($urandom_range(0, 99) < 3) cand_next_mask = link_mask_t'($urandom);
      if ($urandom_range(0, 99) < 3) cand_full = $urandom_range(0, 1);
      if ($urandom_range(0, 99) < 5) return;
    end
    pick = (cand_pick < open_slices.size()) ? cand_pick : open_slices.size() - 1;
    st_wm_cand_valid = 1'b1;
    st_wm_cand.slice_id = open_slices[pick].slice_id;
    st_wm_cand.start = open_slices[pick].start;
    st_wm_cand.ticks = open_slices[pick].ticks;
    st_wm_cand.link_mask = open_slices[pick].link_mask;
    st_wm_cand.older = depth_t'(pick);
    st_wm_cand.window_full = cand_full;
    st_wm_cand.newest_end = open_slices[$].start + tick_time_t'(open_slices[$].ticks);
    st_wm_cand.next_mask = cand_next_mask;
  endfunction

  // Each link runs at its own lead over the oldest slice end, sometimes behind it
  function automatic void traffic_step();
    int picked[2];
    int count;
    count = 0;
    for (int lane = 0; lane < 2; lane++) begin
      int link;
      if ($urandom_range(0, 99) >= update_percent) continue;
      link = $urandom_range(0, NumLinks - 1);
      if (silent_links[link] || (count == 1 && picked[0] == link)) continue;
      picked[count] = link;
      count++;
      rtr_wm_valid[lane] = 1'b1;
      rtr_wm_time[lane].link = link_t'(link);
      if ($urandom_range(0, 999) < backward_permille) begin
        rtr_wm_time[lane].tick_time = oldest_end() - tick_time_t'($urandom_range(1, 300));
      end else begin
        longint signed offset = longint'(lead[link]) - 64 + $urandom_range(0, 96);
        rtr_wm_time[lane].tick_time = oldest_end() + tick_time_t'(offset);
      end
    end
    for (int link = 0; link < NumLinks; link++) begin
      if (!silent_links[link] && $urandom_range(0, 99) < activity_percent) begin
        rx_wm_activity[link] = 1'b1;
      end

      // Keep an item waiting at the grant now and then, on silent links too, for runs of cycles
      if ($urandom_range(0, 999) < pending_percent) pending_runs[link] = !pending_runs[link];
      if (pending_runs[link] || $urandom_range(0, 99) < pending_percent / 10) begin
        rtr_wm_pending[link] = 1'b1;
      end
      if (!silent_links[link] && $urandom_range(0, 999) < capture_permille) begin
        rx_wm_capture[link] = 1'b1;
        rx_wm_age[link] = age_t'(CaptureAgeOffset + $urandom_range(0, 32'(age_ceiling)));
      end
    end
  endfunction

  always @(negedge clk) begin
    rtr_wm_valid = '0;
    rtr_wm_time = '0;
    rtr_wm_pending = '0;
    rx_wm_activity = '0;
    rx_wm_capture = '0;
    for (int link = 0; link < NumLinks; link++) rx_wm_age[link] = age_t'($urandom);
    table_step();
    if (traffic_on) traffic_step();
    for (int lane = 0; lane < 2; lane++) begin
      if (request_time_valid[lane]) begin
        rtr_wm_valid[lane] = 1'b1;
        rtr_wm_time[lane] = request_time[lane];
        request_time_valid[lane] = 1'b0;
      end
    end
    rx_wm_activity   = rx_wm_activity | request_activity | alive_links;
    request_activity = '0;
    rtr_wm_pending   = rtr_wm_pending | pending_links | request_pending;
    request_pending  = '0;
    for (int link = 0; link < NumLinks; link++) begin
      if (rtr_wm_pending[link]) last_pending_cycle[link] = cycle;
    end
    for (int link = 0; link < NumLinks; link++) begin
      if (request_capture[link]) begin
        rx_wm_capture[link] = 1'b1;
        rx_wm_age[link] = request_age[link];
      end
    end
    request_capture = '0;

    // Note the cycle each link turns dead, as seen between edges
    for (int link = 0; link < NumLinks; link++) begin
      if (!wm_cfg_dead_mask[link]) dead_cycle[link] = 0;
      else if (dead_cycle[link] == 0) dead_cycle[link] = cycle;
    end
  end

  // Sequence helpers

  // Wait into the given cycle. Requests made here apply to this cycle, and outputs read here
  // are this cycle's.
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
    #(ClockPeriod / 4);
  endtask

  task automatic start_run(int unsigned window);
    depth = window;
    next_start = TimeOrigin + tick_time_t'($urandom_range(0, 1000));
    wait_cycles(1);
    request_start = 1'b1;
    wait_cycles(2);
  endtask

  task automatic send_time(int lane, int link, tick_time_t value);
    request_time_valid[lane] = 1'b1;
    request_time[lane].link = link_t'(link);
    request_time[lane].tick_time = value;
  endtask

  // Drive a time on every link of the mask, one lane each, over 12 cycles
  task automatic send_all(link_mask_t mask, tick_time_t value);
    for (int link = 0; link < NumLinks; link += 2) begin
      if (mask[link]) send_time(0, link, value);
      if (mask[link+1]) send_time(1, link + 1, value);
      wait_cycles(1);
    end
  endtask

  task automatic close_oldest();
    request_close = 1'b1;
    wait_cycles(2);
  endtask

  task automatic reset_device(int unsigned count);
    @(negedge clk);
    rst_n   = 1'b0;
    running = 1'b0;
    open_slices.delete();
    repeat (count) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(ResetStages);
  endtask

  task automatic quiet_directed(int unsigned window, link_mask_t mask, int unsigned timeout);
    traffic_on = 1'b0;
    table_auto = 1'b0;
    mask_choice = mask;
    ticks_min = 64;
    ticks_max = 64;
    cfg_wm_link_timeout = timeout;
    start_run(window);
  endtask

  // Phase 1: reset values
  task automatic phase_reset_values();
    $display("%s: reset values", test_name);
    wait_cycles(3);
    expect_equal("close after reset", wm_st_close_valid, 0);
    expect_equal("dead after reset", wm_cfg_dead_mask, 0);
    expect_equal("passed after reset", wm_adm_passed, 0);
    expect_equal("timeouts after reset", wm_mon_timeout, 0);
  endtask

  // Phase 2: ties, a time equal to the end, and one live link a tick short
  task automatic phase_ties();
    tick_time_t slice_end;
    $display("%s: ties in the minimum and a time equal to the end", test_name);
    quiet_directed(1, 24'hFF_FFFF, 1_000_000);
    slice_end = oldest_end();
    send_all(24'hFF_FFFF, slice_end);
    wait_cycles(2 * CloseLatency);
    expect_equal("close with every link at the end", wm_st_close_valid, 1);
    expect_equal("close ID with ties", wm_st_close_id, open_slices[0].slice_id);
    expect_equal("passed with every link at the end", wm_adm_passed, 24'hFF_FFFF);
    close_oldest();

    // One link a tick short holds the slice
    slice_end = oldest_end();
    send_all(24'hFF_FFFF & ~24'h00_0100, slice_end + 5);
    send_time(0, 8, slice_end - 1);
    wait_cycles(2 * CloseLatency);
    expect_equal("close with a link a tick short", wm_st_close_valid, 0);
    send_time(1, 8, slice_end);
    wait_cycles(CloseLatency + 1);
    expect_equal("close once the link reaches the end", wm_st_close_valid, 1);
    close_oldest();
  endtask

  // Phase 3: a base move in the same cycle as a link update
  task automatic phase_base_move();
    tick_time_t first_end;
    tick_time_t second_end;
    $display("%s: base move in the same cycle as a link update", test_name);
    quiet_directed(2, 24'h00_000F, 1_000_000);
    first_end  = oldest_end();
    second_end = first_end + 64;
    send_all(24'h00_000E, second_end - 1);
    send_time(0, 0, first_end);
    wait_cycles(CloseLatency + 2);
    expect_equal("first slice passed", wm_st_close_valid, 1);

    // Close the oldest and, in the same cycle, move link 0 just short of the next end. The
    // next slice must wait for it.
    request_close = 1'b1;
    send_time(0, 0, second_end - 1);
    wait_cycles(2 * CloseLatency);
    expect_equal("second slice held by the moved link", wm_st_close_valid, 0);
    send_all(24'h00_000F, second_end);
    wait_cycles(CloseLatency + 1);
    expect_equal("second slice passed", wm_st_close_valid, 1);
    expect_equal("second slice ID", wm_st_close_id, open_slices[0].slice_id);
    close_oldest();
  endtask

  // Death cycle from the watermark timing table: newest time taken from a word presented in
  // cycle p with lag a, last word in cycle q, or no newest time in a run started in cycle r
  function automatic longint unsigned death_by_capture(
      longint unsigned p, longint unsigned a, longint unsigned q, longint unsigned timeout);
    longint unsigned by_age = p + timeout - a;
    longint unsigned by_silence = q + Silence;
    return ((by_age > by_silence) ? by_age : by_silence) + 3;
  endfunction

  // Present a word of a link: activity next cycle, and its capture, if any, eight cycles on
  task automatic word_with_capture(int link, longint unsigned lag_cycles, output int unsigned p);
    p = cycle - 1;
    request_activity[link] = 1'b1;
    wait_cycles(CaptureCycles - 1);
    request_capture[link] = 1'b1;
    request_age[link] = age_t'(lag_cycles + CaptureAgeOffset);
    wait_cycles(1);
  endtask

  task automatic wait_dead(int link, int unsigned limit);
    for (int unsigned waited = 0; waited < limit && !wm_cfg_dead_mask[link]; waited++) begin
      wait_cycles(1);
    end

    // Let the falling edge note the cycle
    wait_cycles(1);
  endtask

  // Phase 4: deaths at the table's cycles, readmission and the timeout cases of the review
  task automatic phase_timeout();
    int unsigned p;
    int unsigned q;
    int unsigned r;
    int unsigned write_cycle;
    longint unsigned expected;
    $display("%s: deaths at the table's cycles and readmission", test_name);

    // No newest time in the run: link 1 silent from START, link 0 sends words all along
    alive_links = 24'h00_0001;
    quiet_directed(1, 24'h00_0003, 40);
    r = start_cycle;
    expected = timeouts_seen;
    wait_dead(1, 2 * Silence);
    expect_equal("death with no newest time", dead_cycle[1], r + Silence + 3);
    expect_equal("one timeout pulse per silent link", timeouts_seen - expected, NumLinks - 1);
    expect_equal("timeout pulse length", wm_mon_timeout & 24'h00_0003, 0);
    expect_equal("link with words stays live", wm_cfg_dead_mask[0], 0);

    // START clears the dead link, and the age then counts from the run start
    cfg_wm_link_timeout = 3000;
    start_run(1);
    r = start_cycle;
    expect_equal("START clears dead links", wm_cfg_dead_mask & 24'h00_0003, 0);
    wait_dead(1, 4000);
    expect_equal("death by age from START", dead_cycle[1], r + 3000 + 3);

    // Age decides: a capture with a lag of 100 cycles and a timeout of 3,000
    start_run(1);
    word_with_capture(1, 100, p);
    wait_dead(1, 4000);
    expect_equal("death by age", dead_cycle[1], death_by_capture(p, 100, p, 3000));

    // Silence decides (the drain of the review's AT-3): age past the timeout, words go on
    cfg_wm_link_timeout = 40;
    start_run(1);
    word_with_capture(1, 100, p);
    wait_cycles(50);
    q = cycle - 1;
    request_activity[1] = 1'b1;
    wait_dead(1, 2000);
    expect_equal("death by silence", dead_cycle[1], death_by_capture(p, 100, q, 40));

    // A word one cycle before the silence limit keeps the link live
    start_run(1);
    wait_cycles(Silence - 1);
    request_activity[1] = 1'b1;
    wait_cycles(4);
    expect_equal("live with a word inside the limit", wm_cfg_dead_mask[1], 0);
    q = cycle - 5;
    wait_dead(1, 2000);
    expect_equal("death after the last word", dead_cycle[1], death_by_capture(0, 0, q, 0));

    // The review's AT-1: at the smallest timeout a link lagging more than it, with a word every
    // few hundred cycles, is never declared dead
    $display("%s: a lasting resend at the smallest timeout", test_name);
    cfg_wm_link_timeout = 26_524;
    start_run(1);
    for (int word = 0; word < 80; word++) begin
      word_with_capture(1, 15 * 2_200 + $urandom_range(0, 15 * 300), p);
      wait_cycles($urandom_range(100, 800));
      if (wm_cfg_dead_mask[1]) break;
    end
    expect_equal("lagging link that keeps sending", wm_cfg_dead_mask[1], 0);
    expect_equal("its age is past the timeout", age[1] >= 26_524, 1);

    // The review's AT-2: a run started ahead of the first TIME message leaves every age at zero,
    // so nothing dies before LINK_TIMEOUT, and words keep the link live however far behind
    start_run(1);
    r = start_cycle;
    wait_cycles(Silence + 10);
    expect_equal("no death at the run start", wm_cfg_dead_mask & 24'h00_0003, 0);
    wait_dead(1, 30_000);
    expect_equal("death by age from a run start", dead_cycle[1], r + 26_524 + 3);

    // LINK_TIMEOUT written down during a run takes effect at once
    cfg_wm_link_timeout = 100_000;
    start_run(1);
    wait_cycles(Silence + 2000);
    expect_equal("silent link under a large timeout", wm_cfg_dead_mask[1], 0);
    write_cycle = cycle;
    cfg_wm_link_timeout = 2000;
    wait_dead(1, 10);
    expect_equal("death after a timeout write", dead_cycle[1], write_cycle + 1);
    cfg_wm_link_timeout = 100_000;
    wait_cycles(3);
    expect_equal("a larger timeout does not revive", wm_cfg_dead_mask[1], 1);

    // The dead link leaves the minimum, so link 0 alone closes the slice
    send_time(0, 0, oldest_end());
    wait_cycles(CloseLatency + 1);
    expect_equal("close without the dead link", wm_st_close_valid, 1);

    // It speaks again, stays dead until the next close, and is in that close's dead mask
    word_with_capture(1, 0, p);
    wait_cycles(4);
    expect_equal("resumed link still dead before the close", wm_cfg_dead_mask & 24'h00_0003,
                 24'h00_0002);
    close_oldest();
    expect_equal("resumed link readmitted after the close", wm_cfg_dead_mask & 24'h00_0003, 0);

    // A readmitted link whose age and silence are past their limits dies again at once
    cfg_wm_link_timeout = 40;
    wait_dead(1, 2 * Silence);
    expect_equal("dead again after the silence", wm_cfg_dead_mask[1], 1);
    request_activity[1] = 1'b1;
    wait_cycles(Silence + 10);
    expected = readmissions;
    close_oldest();
    expect_equal("readmitted at the close", readmissions - expected, 1);
    expect_equal("readmitted and dead again at once", wm_cfg_dead_mask[1], 1);

    // Every link of the mask dead: no close
    alive_links = '0;
    wait_cycles(Silence + 10);
    expect_equal("every link dead", wm_cfg_dead_mask & 24'h00_0003, 24'h00_0003);
    send_all(24'h00_0003, oldest_end() + 100);
    wait_cycles(2 * CloseLatency);
    expect_equal("close with no live link", wm_st_close_valid, 0);
    cfg_wm_link_timeout = 1_000_000;
  endtask

  // Expect the link dead exactly PendingDeadCycles after the router last flagged an item of it
  task automatic expect_pending_death(int link, string name);
    int unsigned last;
    last = last_pending_cycle[link];
    wait_dead(link, 4 * PendingDeadCycles);
    expect_equal(name, dead_cycle[link], last + PendingDeadCycles);
    if (dead_cycle[link] == last + PendingDeadCycles) pending_deaths++;
  endtask

  // Phase 5: items still ahead of the router's grant keep a link live past its age and silence
  task automatic phase_pending();
    int unsigned p;
    int unsigned r;
    int unsigned expected;
    $display("%s: items waiting at the grant past the age and silence limits", test_name);

    // Age and silence are reached while an item waits, and the link dies only once it has gone
    alive_links = 24'h00_0001;
    pending_links = 24'h00_0002;
    quiet_directed(1, 24'h00_0003, 40);
    word_with_capture(1, 100, p);
    wait_cycles(3 * Silence);
    expect_equal("age past the timeout while pending", age[1] >= 40, 1);
    expect_equal("silence at the limit while pending", silence[1], Silence);
    expect_equal("live while an item waits at the grant", wm_cfg_dead_mask[1], 0);
    pending_links = '0;
    expect_pending_death(1, "death after the last pending item");

    // An item that waits again starts the count over
    start_run(1);
    pending_links = 24'h00_0002;
    wait_cycles(Silence + 20);
    pending_links = '0;
    wait_cycles(6);
    request_pending[1] = 1'b1;
    wait_cycles(7);
    expect_equal("live after a new pending item", wm_cfg_dead_mask[1], 0);
    request_pending[1] = 1'b1;
    wait_cycles(3);
    expect_equal("live after another pending item", wm_cfg_dead_mask[1], 0);
    expect_pending_death(1, "death after the count started over");

    // START clears the dead link while an item waits, and the new run keeps it live until the
    // item has gone
    pending_links = 24'h00_0002;
    wait_cycles(4);
    start_run(1);
    expect_equal("START clears a dead link with an item waiting", wm_cfg_dead_mask[1], 0);
    wait_cycles(Silence + 200);
    expect_equal("live in the new run while an item waits", wm_cfg_dead_mask[1], 0);
    pending_links = '0;
    expect_pending_death(1, "death in the new run after the last pending item");

    // An item that leaves in the START cycle: the silence limit of the new run decides
    pending_links = 24'h00_0002;
    wait_cycles(3);
    pending_links = '0;
    request_pending[1] = 1'b1;
    request_start = 1'b1;
    wait_cycles(2);
    r = start_cycle;
    expect_equal("pending item in the START cycle", last_pending_cycle[1], r);
    wait_dead(1, 2 * Silence);
    expect_equal("death by silence after START", dead_cycle[1], r + Silence + 3);

    // A readmitted link past its limits is not declared dead again while an item waits
    request_activity[1] = 1'b1;
    pending_links = 24'h00_0002;
    wait_cycles(Silence + 10);
    expected = readmissions;
    close_oldest();
    expect_equal("readmitted with an item waiting", readmissions - expected, 1);
    expect_equal("readmitted link live while an item waits", wm_cfg_dead_mask[1], 0);
    wait_cycles(20);
    expect_equal("readmitted link still live", wm_cfg_dead_mask[1], 0);
    pending_links = '0;
    expect_pending_death(1, "readmitted link dead after its last pending item");

    // A LINK_TIMEOUT written down while an item waits does not kill the link
    cfg_wm_link_timeout = 100_000;
    start_run(1);
    pending_links = 24'h00_0002;
    wait_cycles(Silence + 100);
    cfg_wm_link_timeout = 50;
    wait_cycles(20);
    expect_equal("timeout write while an item waits", wm_cfg_dead_mask[1], 0);
    pending_links = '0;
    expect_pending_death(1, "death after a timeout write and the last pending item");
    alive_links = '0;
    running = 1'b0;
    cfg_wm_link_timeout = 1_000_000;
    wait_cycles(10);
  endtask

  // Phase 6: the forecast of a candidate behind the oldest slice, from each of its terms
  task automatic phase_forecast();
    tick_time_t cand_end;
    tick_time_t first_start;
    $display("%s: forecast from the end, silence and depth terms", test_name);
    cand_auto = 1'b0;
    cand_pick = 1;
    cand_full = 1'b0;
    cand_next_mask = 24'h00_0002;
    alive_links = 24'h00_0007;
    quiet_directed(4, 24'h00_0007, 1_000_000);
    wait_cycles(10);
    first_start = open_slices[0].start;
    cand_end = first_start + 128;

    // End term: link 0 is 10 ticks short of the candidate's end, link 2 is 3 short
    send_time(0, 0, cand_end - 10);
    send_time(1, 1, cand_end + 5);
    wait_cycles(1);
    send_time(0, 2, cand_end - 3);
    wait_cycles(12);
    expect_equal("forecast from the end term", wm_st_forecast, 150);
    expect_equal("forecast candidate", wm_st_forecast_id, open_slices[1].slice_id);

    // Silence term: link 0 falls 1,000 ticks short, but only 2,000 cycles of silence remain
    send_time(0, 0, cand_end + 20);
    wait_cycles(1);
    cfg_wm_link_timeout = 2000;
    send_time(0, 0, cand_end - 1000);
    wait_cycles(12);
    expect_equal("backward time ignored", wm_st_forecast, 45);
    quiet_directed(4, 24'h00_0007, 500);
    wait_cycles(10);
    first_start = open_slices[0].start;
    cand_end = first_start + 128;
    send_time(0, 0, cand_end - 1000);
    send_time(1, 1, cand_end + 5);
    wait_cycles(1);
    send_time(0, 2, cand_end - 3);
    wait_cycles(12);
    expect_equal("forecast from the silence term", wm_st_forecast, Silence);

    // Age term: a capture 3,000 cycles old against a timeout of 5,000
    cfg_wm_link_timeout = 5000;
    request_capture[0] = 1'b1;
    request_age[0] = age_t'(3000 + CaptureAgeOffset);
    wait_cycles(12);
    expect_equal("forecast from the age term", wm_st_forecast >= 1980 && wm_st_forecast <= 1993, 1);

    // Depth term: with the window full, link 1 leads 20 ticks short of the fourth open slice's
    // end plus one slice length
    cand_full = 1'b1;
    send_time(1, 1, first_start + 256 + 64 - 20);
    wait_cycles(12);
    expect_equal("forecast from the depth term", wm_st_forecast, 300);

    // Every live link past the end: zero
    cand_full = 1'b0;
    send_time(0, 0, cand_end);
    send_time(1, 2, cand_end + 1);
    wait_cycles(12);
    expect_equal("forecast with every link past the end", wm_st_forecast, 0);
    alive_links = '0;
    cand_auto = 1'b1;
    running = 1'b0;
    wait_cycles(10);
  endtask

  // Phase 7: random traffic with slow and silent links, and items waiting at the grant
  task automatic phase_random(int unsigned runs, int unsigned cycles);
    $display("%s: %0d random runs", test_name, runs);
    for (int run = 0; run < runs; run++) begin
      traffic_on = 1'b0;
      table_auto = 1'b1;
      close_percent = $urandom_range(30, 100);
      force_permille = $urandom_range(0, 8);
      ticks_min = slice_ticks_t'($urandom_range(MinSliceTicks, 200));
      ticks_max = ($urandom_range(0, 3) == 0) ? slice_ticks_t'(MaxSliceTicks) : ticks_min + 100;
      do mask_choice = link_mask_t'($urandom) | link_mask_t'($urandom); while (mask_choice == '0);
      silent_links = link_mask_t'($urandom) & link_mask_t'($urandom) & link_mask_t'($urandom);
      update_percent = $urandom_range(30, 100);
      activity_percent = $urandom_range(5, 60);
      backward_permille = $urandom_range(0, 20);
      for (int link = 0; link < NumLinks; link++) lead[link] = $urandom_range(0, 200);
      cfg_wm_link_timeout = $urandom_range(20, 3000);
      capture_permille = $urandom_range(0, 30);
      age_ceiling = $urandom_range(0, 3000);
      pending_percent = $urandom_range(0, 20);
      pending_runs = '0;
      start_run($urandom_range(1, MaxDepth));
      traffic_on = 1'b1;
      for (int step = 0; step < cycles; step += 500) begin
        wait_cycles(500);
        // Wake a silent link now and then, and change the limit during the run
        if ($urandom_range(0, 2) == 0)
          silent_links = silent_links ^ (24'h1 << $urandom_range(0, 23));
        if ($urandom_range(0, 4) == 0) cfg_wm_link_timeout = $urandom_range(20, 3000);
        if ($urandom_range(0, 9) == 0) mask_choice = mask_choice | (24'h1 << $urandom_range(0, 23));
      end
      traffic_on = 1'b0;
      running = 1'b0;
      wait_cycles(10);
    end
  endtask

  // Phase 8: reset in mid-traffic, then a run started in the first cycle after it
  task automatic phase_reset_mid_traffic();
    $display("%s: reset in mid-traffic", test_name);
    table_auto = 1'b1;
    close_percent = 80;
    force_permille = 2;
    silent_links = 24'h80_0001;
    cfg_wm_link_timeout = 60;
    start_run(4);
    traffic_on = 1'b1;
    wait_cycles(700);
    reset_device(3);
    request_start = 1'b1;
    wait_cycles(1500);
    traffic_on = 1'b0;
    running = 1'b0;
    wait_cycles(10);
  endtask

  `include "bw_tb_reset.svh"

  initial begin
    if (!$value$plusargs("TEST_NAME=%s", test_name)) test_name = "tb_watermark";
    errors = 0;
    checks = 0;
    cycle = 0;
    watermark_closes = 0;
    forced_closes = 0;
    timeouts_seen = 0;
    readmissions = 0;
    pending_deaths = 0;
    forecasts_checked = 0;
    forecast_from_end = 0;
    forecast_from_silence = 0;
    forecast_from_depth = 0;
    forecast_zero = 0;
    cand_auto = 1'b1;
    cand_pick = 0;
    cand_next_mask = '1;
    cand_full = 1'b0;
    last_term = "";
    st_wm_cand_valid = 1'b0;
    st_wm_cand = '0;
    start_reset();
    rtr_wm_valid = '0;
    rtr_wm_time = '0;
    rx_wm_activity = '0;
    cfg_wm_link_timeout = 32'd120_000;
    st_wm_run_start = 1'b0;
    st_wm_running = 1'b0;
    st_wm_oldest_valid = 1'b0;
    st_wm_oldest = '0;
    next_id = 32'hFFFF_FFFD;
    next_start = TimeOrigin;
    depth = 1;
    close_percent = 100;
    force_permille = 0;
    ticks_min = 64;
    ticks_max = 64;
    mask_choice = '1;
    table_auto = 1'b0;
    request_close = 1'b0;
    request_start = 1'b0;
    running = 1'b0;
    traffic_on = 1'b0;
    silent_links = '0;
    update_percent = 50;
    activity_percent = 20;
    backward_permille = 0;
    request_time_valid = '{1'b0, 1'b0};
    request_activity = '0;
    alive_links = '0;
    request_capture = '0;
    pending_links = '0;
    request_pending = '0;
    pending_percent = 0;
    pending_runs = '0;
    capture_permille = 10;
    age_ceiling = 100;
    start_cycle = 0;
    for (int link = 0; link < NumLinks; link++) begin
      request_age[link] = '0;
      dead_cycle[link]  = 0;
      last_pending_cycle[link] = 0;
    end
    for (int link = 0; link < NumLinks; link++) lead[link] = 0;
    reset_model();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    phase_reset_values();
    phase_ties();
    phase_base_move();
    phase_timeout();
    phase_pending();
    phase_forecast();
    phase_random(6, 6000);
    phase_reset_mid_traffic();

    $display("%s: %0d close results, %0d forced closes, %0d timeouts, %0d readmissions", test_name,
             watermark_closes, forced_closes, timeouts_seen, readmissions);
    $display(
        "%s: %0d forecasts checked, %0d from the end, %0d from silence, %0d from depth, %0d zero",
        test_name, forecasts_checked, forecast_from_end, forecast_from_silence,
        forecast_from_depth, forecast_zero);
    checks++;
    if (forecast_from_end == 0 || forecast_from_silence == 0 || forecast_from_depth == 0 ||
        forecast_zero == 0) begin
      fail("random traffic did not produce a forecast from every term");
    end
    checks++;
    if (watermark_closes == 0 || timeouts_seen == 0 || readmissions == 0) begin
      fail("random traffic did not close, time out and readmit");
    end
    $display("%s: %0d deaths timed from the last pending item", test_name, pending_deaths);
    checks++;
    if (pending_deaths != 5) fail("not every pending case ended in a timed death");
    $display("%s: %0d checks, %0d errors", test_name, checks, errors);
    if (errors == 0 && checks > 0 && bw_sva_pkg::failures == 0) begin
      $display("TEST PASSED: %s", test_name);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %s", test_name);
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "%s: watchdog expired after %0d cycles", test_name, WatchdogCycles);
  end

endmodule
