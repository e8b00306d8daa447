// Top-level verification environment

typedef class bw_env;
typedef class bw_adm_monitor;

// Extension point for tests and checkers kept in their own files. A hook sees
// every cycle, every PHY word and every record, and can take a record that is
// not a slice record (an event) away from the slice scoreboard.
//
// A process of its own that waits for the clock edge may run before or after
// the cycle loop, because the order of processes woken by one edge is not
// defined. Work that must see the environment before its step in a cycle goes
// in before_step, and work that must see it after goes in cycle or waits for
// the stepped event.
class bw_env_hook;
  virtual function void before_step(bw_env env);
  endfunction

  virtual function void cycle(bw_env env);
  endfunction

  virtual function void word(bw_env env, int unsigned link, tb_word_t word);
  endfunction

  virtual function bit take_record(bw_env env, bw_record record);
    return 0;
  endfunction

  virtual function void core_reset(bw_env env);
  endfunction
endclass

// Timestamp of the release script, far from a local time near zero
localparam bit [23:0] ReleaseTimestamp = 24'h60_0000;

// A link word or timing message placed on an exact clk edge after a core
// reset release, edge 1 being the first rising edge after rst_n rises
typedef struct {
  int unsigned at_edge;
  int link;
  bit [31:0] data;
  bit ctrl;
} bw_release_item_t;

class bw_env;
  string name;
  virtual bw_phy_if phy;
  virtual bw_uplink_if up;
  virtual bw_timing_if tim;
  virtual bw_apb_if apb;
  virtual bw_ctl_if ctl;

  bw_clock_state clock;
  bw_ref_model model;
  bw_scoreboard scoreboard;
  bw_run_control rc;
  bw_fe_link fe[24];
  bw_rx_mirror mirror[24];
  bw_serializer serializer[4];

  // Timing stream
  bit timing_enabled;
  int unsigned time_interval = 64;
  real trigger_chance = 0.0;

  // Local time of the block, ahead of the true tick by local_offset ticks. A TIME
  // message carries the true tick plus time_jump and loads local time two cycles on.
  longint time_jump;
  longint local_offset;
  bit time_now;
  protected longint loaded_offset;
  protected longint unsigned load_cycle;
  protected bit load_pending;

  // Watchdog and progress
  longint unsigned watchdog_cycles = 2_000_000;
  longint unsigned progress_cycles = 100_000;
  bit check_hold = 1;
  bit allow_overflows;
  longint unsigned reset_release_cycle;
  longint unsigned words_sent;
  longint unsigned link_words[24];
  bw_env_hook hooks[$];
  event stepped;

  // Outcome counters and the first model hit of the current run, so that a run
  // after a STOP is checked on its own while the counters keep counting
  int first_run_hit;
  tb_link_stats_t run_base[24];
  protected bw_record held_records[$];

  // Rising clk edges since rst_n rose, and the port items placed on them.
  // Scripted words bypass the receiver mirror and the model, so a test that
  // uses them resets the core again before its next run.
  int unsigned release_edge;
  bw_release_item_t release_words[$];
  bw_release_item_t release_messages[$];
  bit [23:0] queued_triggers[$];
  int unsigned triggers_presented;

  // Newest environment, for checkers and cover points that join it
  static bw_env last_built;

  function new(string name, virtual bw_phy_if phy, virtual bw_uplink_if up,
               virtual bw_timing_if tim, virtual bw_apb_if apb, virtual bw_ctl_if ctl);
    this.name = name;
    this.phy  = phy;
    this.up   = up;
    this.tim  = tim;
    this.apb  = apb;
    this.ctl  = ctl;
    void'($value$plusargs("TEST_NAME=%s", this.name));
    clock = new();
    model = new();
    scoreboard = new(model);
    rc = new(apb, clock, model);
    foreach (fe[l]) begin
      fe[l] = new(l);
      mirror[l] = new(l);
    end
    foreach (serializer[u]) serializer[u] = new(u);
    last_built = this;
    $display("[0] %s: environment built", this.name);
  endfunction

  function void add_hook(bw_env_hook hook);
    hooks.push_back(hook);
  endfunction

  // Start the cycle loop, the watchdog and both resets
  task start();
    fork
      cycle_loop();
    join_none
    ctl.rst_n   <= 1'b0;
    apb.presetn <= 1'b0;
    repeat (20) @(posedge phy.clk);
    apb.presetn <= 1'b1;
    ctl.rst_n   <= 1'b1;
    clock.core_in_reset = 0;
    clock.guard = 8;
    reset_release_cycle = clock.cycle;
    repeat (40) @(posedge phy.clk);
    $display("[%0d] %s: out of reset", clock.cycle, name);
  endtask

  // Start under a watchdog, with an admission monitor and a link timeout where
  // given, and build a run's set on the default one with bursts of 34 ticks
  // and gaps of 6 on the traffic links
  task setup_run(output tb_param_set_t set, input longint unsigned watchdog,
                 input int unsigned slice_ticks, input int unsigned window,
                 input bit [23:0] link_mask, input bit [23:0] traffic,
                 input int unsigned spacing = 1, input int unsigned link_timeout = 0,
                 input bw_adm_monitor adm = null);
    watchdog_cycles = watchdog;
    start();
    if (adm != null) adm.start();
    if (link_timeout != 0) rc.set_link_timeout(link_timeout);
    set = tb_default_set();
    set.slice_ticks = slice_ticks;
    set.window = window;
    set.link_mask = link_mask;
    set_traffic(traffic, 34.0, 1.0, 6.0, 1.0, spacing);
  endtask

  // Wait for a beat of a record on an uplink, counted from the record's first beat. A record
  // already under way is skipped because it may be about to end, and so is a record that ends
  // before the count.
  task wait_record_beat(int unsigned u, int unsigned beat);
    int unsigned beats;
    longint unsigned waited;
    bit counting;

    // Find out whether a record is under way
    @(negedge up.clk);
    counting = serializer[u].current == null;
    beats = 0;
    waited = 0;

    // Count beats from the next record start
    while (beats < beat) begin
      @(posedge up.clk);
      waited++;
      if (waited == 200_000) $fatal(1, "%s: uplink %0d carried no record", name, u);
      if (up.tvalid[u] && up.tready[u]) begin
        if (counting) beats++;
        if (up.tlast[u]) begin
          counting = 1;
          beats = 0;
        end
      end
    end
  endtask

  // Fail if the record on an uplink ends while the test holds that uplink in XOFF, because a
  // stall then leaves no slot busy. The watch ends in the cycle after the XOFF is released.
  task watch_forced_xoff(int unsigned u);
    int unsigned beats;
    beats = 0;
    do begin
      @(posedge up.clk);
      if (up.tvalid[u] && up.tready[u]) begin
        beats++;
        if (up.tlast[u])
          $fatal(1, "%s: the record on uplink %0d ended %0d beats into XOFF, so no slot stays busy",
                 name, u, beats);
      end
    end while (serializer[u].force_xoff);
    $display("[%0d] %s: uplink %0d XOFF released after %0d beats in XOFF", clock.cycle, name, u,
             beats);
  endtask

  // Hold every uplink in XOFF from beat 8 of a record on uplink 0, past the header and a link
  // block, and keep watching that record until the test releases uplink 0
  task xoff_mid_record();
    wait_record_beat(0, 8);
    foreach (serializer[u]) serializer[u].force_xoff = 1;
    $display("[%0d] %s: every uplink in XOFF from beat 8 of a record on uplink 0", clock.cycle,
             name);
    fork
      watch_forced_xoff(0);
    join_none
  endtask

  task wait_cycles(int unsigned count);
    repeat (count) @(posedge phy.clk);
  endtask

  task wait_ticks(int unsigned count);
    repeat (count * 15) @(posedge phy.clk);
  endtask

  // Drive every clk cycle: time, front ends, PHYs, timing, uplinks, checks
  protected task cycle_loop();
    clock.core_in_reset = 1;
    forever begin
      @(posedge phy.clk);
      foreach (hooks[i]) hooks[i].before_step(this);
      clock.cycle++;
      if (clock.cycle >= watchdog_cycles) begin
        $fatal(1, "%s: watchdog expired after %0d cycles", name, clock.cycle);
      end
      if (clock.cycle % progress_cycles == 0)
        $display(
            "[%0d] %s: tick %0h, %0d records, %0d hits accepted, %0d errors",
            clock.cycle,
            name,
            clock.now,
            scoreboard.records,
            model.hits.size(),
            bw_report::errors
        );
      release_edge = ctl.rst_n ? release_edge + 1 : 0;
      check_reset_outputs();
      if (clock.guard != 0) clock.guard--;
      advance_time();
      follow_local_time();
      drive_links();
      if (!clock.core_in_reset) model.step(clock.cycle);
      if (!drive_scripted_timing()) drive_timing();
      drive_uplinks();
      foreach (hooks[i]) hooks[i].cycle(this);
      ->stepped;
    end
  endtask

  // Skip the first edge of the power-on reset, because a flop whose reset net
  // starts low in a random initial state only sees that reset at a clock edge.
  // The core stays in reset up to edge 4 of a release, so the outputs sampled
  // at those edges are still those of reset.
  protected function void check_reset_outputs();
    if (clock.cycle < 3) return;
    if (clock.core_in_reset || !ctl.rst_n || release_edge <= 4) begin
      bw_report::check(up.tvalid == 0, "tvalid high while the core is in reset");
      bw_report::check(&phy.hold, "fe_hold not asserted on every link during core reset");
    end else if (check_hold && ctl.rst_n && clock.cycle > reset_release_cycle + 20) begin
      check_hold_rules();
    end
  endfunction

  // Hold is raised only during a run, under a HOLD epoch or while a commit to
  // HOLD is armed. Under overload it covers every link whatever the masks, so
  // the masks bound nothing here. The model opens slices ahead of the block, so
  // the epochs that may be the block's newest reach 32 slices back from the
  // model's oldest.
  protected function void check_hold_rules();
    bw_run_info run;
    bit any_hold_policy;
    int first;
    if (phy.hold == 0) return;
    model.note_admission(clock.cycle);
    run = model.run;
    if (run == null || (run.drained && clock.cycle > run.drained_cycle + 4)) begin
      bw_report::check(0, $sformatf("fe_hold %06h raised outside a run", phy.hold));
      return;
    end
    any_hold_policy = model.hold_commit_armed();
    first = (run.oldest > 32) ? run.oldest - 32 : 0;
    for (int k = first; k <= run.newest + 1; k++)
    if (model.set_of(k).policy == 1'b0) any_hold_policy = 1;
    bw_report::check(any_hold_policy, $sformatf(
                     "fe_hold %06h raised with no HOLD epoch open", phy.hold));
  endfunction

  protected function void advance_time();
    clock.phase++;
    if (clock.phase < 15) return;
    clock.phase = 0;
    clock.now++;
    foreach (fe[l]) fe[l].tick(clock.now, clock.cycle, phy.hold[l]);
  endfunction

  function tb_time_t local_time();
    return tb_time_t'(longint'(clock.now) + local_offset);
  endfunction

  protected function void follow_local_time();
    if (!load_pending || clock.cycle < load_cycle) return;
    local_offset = loaded_offset;
    load_pending = 0;
  endfunction

  protected function void drive_links();
    bit [23:0] valid;
    bit [23:0][31:0] data;
    bit [23:0] ctrl;
    valid = 0;
    ctrl  = 0;
    data  = phy.data;
    for (int l = 0; l < 24; l++) begin
      tb_word_t word;
      bw_release_item_t item;
      if (take_release_item(release_words, l, item)) begin
        valid[l] = 1;
        data[l]  = item.data;
        ctrl[l]  = item.ctrl;
      end else if (clock.guard == 0 && fe[l].transmit(clock.cycle, word)) begin
        valid[l] = 1;
        data[l]  = word.data;
        ctrl[l]  = word.ctrl;
        words_sent++;
        link_words[l]++;
        foreach (hooks[i]) hooks[i].word(this, l, word);
        if (!clock.core_in_reset) accept_word(l, word);
      end else if (clock.cycle[1:0] == 2'(l)) begin
        data[l] = $urandom;
        ctrl[l] = $urandom;
      end
    end
    phy.valid <= valid;
    phy.data  <= data;
    phy.ctrl  <= ctrl;
  endfunction

  // Pass a word to the receiver mirror and its output to the model
  protected function void accept_word(int unsigned l, tb_word_t word);
    model.link_word(l, clock.cycle);
    mirror[l].word(word.data, word.ctrl, local_time());
    if (mirror[l].out_marker && model.idles_dropped[l]) begin
      model.overflowed[l] = 1;
      return;
    end
    if (mirror[l].out_newest)
      model.link_time_word(l, mirror[l].out_newest_time, local_time(), clock.cycle);
    foreach (mirror[l].out_hit_time[i])
    model.add_hit(l, mirror[l].out_hit_time[i], mirror[l].out_hit_payload[i], clock.cycle);
    if (mirror[l].out_marker) model.add_marker(l, mirror[l].out_marker_time, clock.cycle);
  endfunction

  // Take the item of a link (-1 for the timing port) that is due in the
  // cycle ending at the next edge
  protected function bit take_release_item(ref bw_release_item_t items[$], input int link,
                                           output bw_release_item_t item);
    foreach (items[i]) begin
      if (items[i].link == link && items[i].at_edge == release_edge + 1 && release_edge != 0) begin
        item = items[i];
        items.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction

  // Present a scripted timing message, or a queued trigger in a cycle in which
  // the timing model sends nothing, because it only sends on a tick's first cycle
  protected function bit drive_scripted_timing();
    bw_release_item_t item;
    if (take_release_item(release_messages, -1, item)) begin
      tim.valid <= 1'b1;
      tim.kind <= item.ctrl;
      tim.timestamp <= item.data[23:0];
      return 1;
    end
    if (queued_triggers.size() == 0 || clock.phase == 0) return 0;
    tim.valid <= 1'b1;
    tim.kind <= 1'b1;
    tim.timestamp <= queued_triggers.pop_front();
    triggers_presented++;
    return 1;
  endfunction

  // Place a link word on an edge after the next core reset release
  function void word_at_release(int unsigned at_edge, int unsigned link, bit [31:0] data, bit ctrl);
    bw_release_item_t item;
    item.at_edge = at_edge;
    item.link = link;
    item.data = data;
    item.ctrl = ctrl;
    release_words.push_back(item);
  endfunction

  // Place a TIME (kind 0) or TRIGGER (kind 1) message on an edge after the
  // next core reset release
  function void message_at_release(int unsigned at_edge, bit kind, bit [23:0] timestamp);
    bw_release_item_t item;
    item.at_edge = at_edge;
    item.link = -1;
    item.data = {8'd0, timestamp};
    item.ctrl = kind;
    release_messages.push_back(item);
  endfunction

  // Move the detector's clock and the front ends forward, and bring local time
  // after them with one TIME message in the next cycle. Local time stays where it
  // was until the message loads it, two cycles on.
  task jump_time(longint unsigned ticks);
    do @(negedge phy.clk); while (load_pending);
    clock.rebase(clock.now + ticks);
    local_offset -= longint'(ticks);
    time_now = 1;
    $display("[%0d] %s: detector clock %0d ticks on to %0h, TIME message follows", clock.cycle,
             name, ticks, clock.now);
  endtask

  function void queue_trigger(bit [23:0] timestamp);
    queued_triggers.push_back(timestamp);
  endfunction

  protected virtual function void drive_timing();
    bit send;
    send = timing_enabled && clock.guard == 0 && !clock.core_in_reset;
    if (send && (time_now || (clock.phase == 0 && clock.now % time_interval == 0))) begin
      time_now = 0;
      tim.valid <= 1'b1;
      tim.kind <= 1'b0;
      tim.timestamp <= 24'(longint'(clock.now) + time_jump);
      loaded_offset = time_jump;
      load_cycle = clock.cycle + 2;
      load_pending = 1;
    end else if (send && clock.phase == 0 && tb_chance(trigger_chance)) begin
      tim.valid <= 1'b1;
      tim.kind <= 1'b1;
      tim.timestamp <= clock.now[23:0] - 24'd200;
    end else begin
      tim.valid <= 1'b0;
      tim.kind <= 1'($urandom);
      tim.timestamp <= 24'($urandom);
    end
  endfunction

  protected function void drive_uplinks();
    bit [3:0] ready;
    bit [3:0] xoff;
    release_held_records();
    foreach (serializer[u]) begin
      bw_record record;
      if (clock.core_in_reset || !ctl.rst_n) serializer[u].core_reset();
      record = serializer[u].step(
          clock.cycle,
          clock.now,
          up.tvalid[u],
          up.tready[u],
          up.tlast[u],
          up.tdata[u],
          up.xoff[u],
          ready[u],
          xoff[u]
      );
      if (record != null) begin
        bit taken;
        note_stop(record);
        taken = 0;
        foreach (hooks[i]) if (!taken) taken = hooks[i].take_record(this, record);
        if (!taken) take_record(record);
      end
    end
    up.tready <= ready;
    up.xoff   <= xoff;
  endfunction

  // Hold back a record of a slice at or after the target of a commit still in
  // flight, and every record after it, until the model knows the outcome
  protected virtual function void take_record(bw_record record);
    if (held_records.size() != 0 ||
        (record.items.size() > 1 && model.waits_for_commit(record.items[1]))) begin
      held_records.push_back(record);
      return;
    end
    scoreboard.add(record);
  endfunction

  // Tell the model of a slice record closed by run stop
  protected function void note_stop(bw_record record);
    int count;
    count = record.items.size();
    if (count < TbHeaderItems + TbTrailerItems || record.items[0][27:24] != 4'h0) return;
    model.stop_record_seen(record.items[count-TbTrailerItems][7:0], record.last_cycle);
  endfunction

  protected function void release_held_records();
    if (model.commit_in_flight) return;
    while (held_records.size() != 0) scoreboard.add(held_records.pop_front());
  endfunction

  // Core reset alone, in the middle of whatever runs
  task core_reset(int unsigned cycles);
    $display("[%0d] %s: core reset for %0d cycles", clock.cycle, name, cycles);
    @(posedge phy.clk);
    ctl.rst_n <= 1'b0;
    @(posedge phy.clk);
    clock.core_in_reset = 1;
    while (held_records.size() != 0) scoreboard.add(held_records.pop_front());
    model.core_reset();
    scoreboard.core_reset();
    first_run_hit = model.hits.size();
    foreach (run_base[l]) run_base[l] = '{default: 0};
    foreach (mirror[l]) mirror[l].reset();
    foreach (serializer[u]) serializer[u].core_reset();
    foreach (hooks[i]) hooks[i].core_reset(this);
    repeat (cycles) @(posedge phy.clk);
    ctl.rst_n <= 1'b1;
    @(posedge phy.clk);
    clock.core_in_reset = 0;
    clock.guard = 8;
    reset_release_cycle = clock.cycle;
    $display("[%0d] %s: core reset released", clock.cycle, name);
  endtask

  // Script the ports around the next core reset release. Four idles on link
  // early from edge 4 leave it unlocked, because the one at edge 4 is ignored.
  // Four idles on link first from edge 5 lock it, and a frame of one hit
  // follows. A TRIGGER at edge 4 is ignored. With time_first, a TIME message
  // at edge 5 sets local time for the frame's header; otherwise TRIGGER is
  // presented again at edge 5 and TIME at edge 6.
  function void script_release(int unsigned early, int unsigned first, bit time_first);
    bit [31:0] idle;
    bit [31:0] header;
    bit [31:0] hit;
    bit [15:0] crc;
    header = {4'hA, 4'h0, ReleaseTimestamp};
    hit = {8'd1, 5'd0, 19'h1_2345};
    crc = tb_crc16_word(tb_crc16_word(16'hFFFF, header), hit);
    idle = {4'h5, 4'h0, ReleaseTimestamp};
    for (int unsigned e = 4; e <= 7; e++) word_at_release(e, early, idle, 1'b1);
    for (int unsigned e = 5; e <= 8; e++) word_at_release(e, first, idle, 1'b1);
    word_at_release(9, first, header, 1'b1);
    word_at_release(10, first, hit, 1'b0);
    word_at_release(11, first, {4'hE, 3'd0, 4'h0, 5'd1, crc}, 1'b1);
    message_at_release(4, 1'b1, ReleaseTimestamp);
    if (time_first) begin
      message_at_release(5, 1'b0, ReleaseTimestamp);
    end else begin
      message_at_release(5, 1'b1, ReleaseTimestamp);
      message_at_release(6, 1'b0, ReleaseTimestamp);
    end
  endfunction

  // Check the counters that the release script leaves: no run is active, so the
  // hit is pre-run and a TRIGGER that was taken is ignored
  task check_release(int unsigned early, int unsigned first, bit time_first);
    tb_link_stats_t stats;
    bit [31:0] value;
    int unsigned triggers_taken;
    bw_report::check(release_words.size() == 0 && release_messages.size() == 0,
                     "release script not presented");
    rc.read_link_stats(early, stats);
    $display("[%0d] %s: link %0d after idles from edge 4: locked %0d, frames %0d, hits %0d",
             clock.cycle, name, early, stats.locked, stats.frames, stats.hits);
    bw_report::check(!stats.locked && stats.frames == 0 && stats.hits == 0, $sformatf(
                     "link %0d locked %0d with %0d frames: the idle at edge 4 was taken",
                     early,
                     stats.locked,
                     stats.frames
                     ));
    bw_report::check(
        stats.framing_errors == 0 && stats.timestamp_errors == 0 && stats.crc_errors == 0,
        $sformatf("link %0d counted errors while unlocked", early));
    rc.read_link_stats(first, stats);
    $display(
        "[%0d] %s: link %0d after idles from edge 5: locked %0d, frames %0d, hits %0d, prerun %0d, timestamp errors %0d",
        clock.cycle, name, first, stats.locked, stats.frames, stats.hits, stats.prerun,
        stats.timestamp_errors);
    bw_report::check(stats.locked && stats.frames == 1 && stats.hits == 1 && stats.prerun == 1,
                     $sformatf(
                     "link %0d locked %0d with %0d frames, %0d hits, %0d pre-run: expected the idle at edge 5 taken",
                     first,
                     stats.locked,
                     stats.frames,
                     stats.hits,
                     stats.prerun
                     ));
    bw_report::check(
        stats.framing_errors == 0 && stats.timestamp_errors == 0 &&
                     stats.crc_errors == 0 && stats.placed == 0,
        $sformatf(
        "link %0d: framing %0d, timestamp %0d, CRC %0d errors, %0d placed",
        first,
        stats.framing_errors,
        stats.timestamp_errors,
        stats.crc_errors,
        stats.placed
        ));
    triggers_taken = time_first ? 0 : 1;
    rc.read(RegTrigIgnored, value);
    bw_report::check(value == triggers_taken, $sformatf(
                     "TRIG_IGNORED %0d after TRIGGER at edge 4%s, expected %0d",
                     value,
                     time_first ? "" : " and 5",
                     triggers_taken
                     ));
    for (int i = 0; i < 3; i++) begin
      rc.read(RegTrigAccepted + 12'(4 * i), value);
      bw_report::check(
          value == 0, $sformatf(
          "trigger counter %03h reads %0d with no run", RegTrigAccepted + 12'(4 * i), value));
    end
  endtask

  // Queue a TRIGGER 200 ticks behind local time, well inside the trigger
  // horizon, so a streaming run ignores it rather than counting it late
  function void queue_streaming_trigger();
    queue_trigger(24'(local_time() - 200));
  endfunction

  // Every trigger presented in a streaming run, or with no run, is ignored
  task check_triggers_ignored();
    bit [31:0] value;
    bw_report::check(queued_triggers.size() == 0, $sformatf(
                     "%0d queued triggers never presented", queued_triggers.size()));
    rc.read(RegTrigIgnored, value);
    $display("[%0d] %s: %0d triggers presented, TRIG_IGNORED %0d", clock.cycle, name,
             triggers_presented, value);
    bw_report::check(
        value == triggers_presented, $sformatf(
        "TRIG_IGNORED %0d, expected the %0d triggers presented", value, triggers_presented));
  endtask

  // Start every front end: a lock preamble, then hits from the run start
  function void start_links(tb_time_t hits_from);
    timing_enabled = 1;
    foreach (fe[l]) if (!fe[l].silent) fe[l].start(hits_from);
  endfunction

  // Stop new hits and wait until every front end has sent what it holds
  task drain_front_ends(int unsigned limit_ticks);
    bit busy;
    int unsigned waited;
    foreach (fe[l]) fe[l].quiet = 1;
    waited = 0;
    do begin
      wait_ticks(1);
      waited++;
      busy = 0;
      foreach (fe[l]) if (fe[l].busy()) busy = 1;
    end while (busy && waited < limit_ticks);
    bw_report::check(!busy, $sformatf("front ends still hold words %0d ticks after hits stopped",
                                      limit_ticks));
  endtask

  // Stop hits, drain the link queues, then silence the links
  task quiesce_links();
    bit busy;
    int unsigned waited;
    foreach (fe[l]) fe[l].quiet = 1;
    waited = 0;
    do begin
      wait_ticks(4);
      waited++;
      busy = 0;
      foreach (fe[l]) if (fe[l].words.size() != 0 || fe[l].backlog_time.size() != 0) busy = 1;
    end while (busy && waited < 5000);
    foreach (fe[l]) fe[l].running = 0;
    wait_cycles(3000);
    $display("[%0d] %s: links quiet", clock.cycle, name);
  endtask

  // Apply a traffic profile to every link in the mask
  function void set_traffic(bit [23:0] mask, real mean_active, real cv2_active, real mean_silent,
                            real cv2_silent, int unsigned spacing = 1);
    foreach (fe[l]) begin
      if (mask[l]) fe[l].source = new(mean_active, cv2_active, mean_silent, cv2_silent, spacing);
      else fe[l].silent = 1;
    end
  endfunction

  function void set_skew(int unsigned max_latency, int unsigned jitter);
    foreach (fe[l]) begin
      fe[l].latency = (l == 0) ? 0 : tb_range(0, max_latency);
      fe[l].jitter  = jitter;
    end
  endfunction

  // Compare every link's counters with the model after a run has drained
  task check_counters(bit check_totals = 1);
    tb_link_stats_t stats;
    int unsigned expected_placed[24];
    int unsigned expected_prerun[24];
    int unsigned expected_truncated[24];
    int unsigned stale_max;
    int unsigned stale_min[24];
    int unsigned masked_min[24];
    int unsigned masked_or_stale[24];
    int unsigned truncated_or_stale[24];
    bw_run_info run;
    run = model.run;

    // Start from what the runs before this one left
    foreach (run_base[l]) begin
      expected_placed[l] = run_base[l].placed;
      expected_prerun[l] = run_base[l].prerun;
      expected_truncated[l] = run_base[l].truncated;
      stale_min[l] = run_base[l].stale;
      masked_min[l] = run_base[l].masked;
    end

    // Classify every hit of this reset generation since the run's base
    for (int i = first_run_hit; i < model.hits.size(); i++) begin
      tb_hit_t hit;
      int k;
      hit = model.hits[i];
      if (hit.generation != model.generation) continue;
      k = hit.slice_index;
      if (k == -1) expected_prerun[hit.link]++;
      else if (k == -2) begin
        if (hit.tick_time < run.start_time) expected_prerun[hit.link]++;
        else stale_min[hit.link]++;
      end else if (k > run.newest) masked_min[hit.link]++;
      else if (!model.in_mask(k, hit.link)) begin
        if (model.must_place(k, hit.commit_cycle)) masked_min[hit.link]++;
        else masked_or_stale[hit.link]++;
      end else if (hit.found) expected_placed[hit.link]++;
      else if (hit.start_either) expected_prerun[hit.link]++;
      else if (run.truncated.exists(k)) begin
        if (model.must_place(k, hit.commit_cycle, hit.link)) expected_truncated[hit.link]++;
        else truncated_or_stale[hit.link]++;
      end else begin
        stale_min[hit.link]++;
        if (model.must_place(k, hit.commit_cycle, hit.link))
          bw_report::error($sformatf(
                           "link %0d hit at %0h of slice %0d was never emitted",
                           hit.link,
                           hit.tick_time,
                           run.first_id + k
                           ));
      end
    end

    // Read and compare each link's snapshot
    for (int l = 0; l < 24; l++) begin
      int unsigned outcomes;
      rc.read_link_stats(l, stats);
      outcomes = stats.placed + stats.stale + stats.masked + stats.truncated + stats.prerun;
      if (stats.hits != 0 || stats.frames != 0 || mirror[l].hits != 0)
        $display(
            "[%0d] link %2d: hits %0d placed %0d stale %0d masked %0d truncated %0d prerun %0d frames %0d crc %0d framing %0d ts %0d",
            clock.cycle,
            l,
            stats.hits,
            stats.placed,
            stats.stale,
            stats.masked,
            stats.truncated,
            stats.prerun,
            stats.frames,
            stats.crc_errors,
            stats.framing_errors,
            stats.timestamp_errors
        );
      bw_report::check(stats.hits == mirror[l].hits, $sformatf(
                       "link %0d: SNAP_HITS %0d, expected %0d", l, stats.hits, mirror[l].hits));
      bw_report::check(stats.frames == mirror[l].frames, $sformatf(
                       "link %0d: SNAP_FRAMES %0d, expected %0d", l, stats.frames, mirror[l].frames
                       ));
      bw_report::check(outcomes == stats.hits, $sformatf(
                       "link %0d: outcomes add up to %0d, SNAP_HITS %0d", l, outcomes, stats.hits));
      bw_report::check(
          stats.placed == expected_placed[l], $sformatf(
          "link %0d: SNAP_PLACED %0d, hits seen in records %0d", l, stats.placed, expected_placed[l]
          ));
      bw_report::check(
          stats.prerun == expected_prerun[l], $sformatf(
          "link %0d: SNAP_PRERUN %0d, expected %0d", l, stats.prerun, expected_prerun[l]));
      stale_max = stale_min[l] + masked_or_stale[l] + truncated_or_stale[l];
      bw_report::check(
          stats.truncated >= expected_truncated[l] &&
                       stats.truncated <= expected_truncated[l] + truncated_or_stale[l],
          $sformatf(
          "link %0d: SNAP_TRUNCATED %0d, expected %0d to %0d",
          l,
          stats.truncated,
          expected_truncated[l],
          expected_truncated[l] + truncated_or_stale[l]
          ));
      bw_report::check(
          stats.stale >= stale_min[l] && stats.stale <= stale_max, $sformatf(
          "link %0d: SNAP_STALE %0d, expected %0d to %0d", l, stats.stale, stale_min[l], stale_max
          ));
      bw_report::check(
          stats.masked >= masked_min[l] && stats.masked <= masked_min[l] + masked_or_stale[l],
          $sformatf(
          "link %0d: SNAP_MASKED %0d, expected %0d to %0d",
          l,
          stats.masked,
          masked_min[l],
          masked_min[l] + masked_or_stale[l]
          ));
      bw_report::check(
          stats.crc_errors == mirror[l].crc_errors, $sformatf(
          "link %0d: SNAP_CRC_ERRORS %0d, expected %0d", l, stats.crc_errors, mirror[l].crc_errors
          ));
      bw_report::check(
          stats.framing_errors >= mirror[l].framing_min &&
                       stats.framing_errors <= mirror[l].framing_max,
          $sformatf(
          "link %0d: SNAP_FRAMING_ERRORS %0d, expected %0d to %0d",
          l,
          stats.framing_errors,
          mirror[l].framing_min,
          mirror[l].framing_max
          ));
      bw_report::check(stats.timestamp_errors == mirror[l].timestamp_errors, $sformatf(
                       "link %0d: SNAP_TIMESTAMP_ERRORS %0d, expected %0d",
                       l,
                       stats.timestamp_errors,
                       mirror[l].timestamp_errors
                       ));
      bw_report::check(stats.lock_losses == mirror[l].lock_losses, $sformatf(
                       "link %0d: SNAP_LOCK_LOSSES %0d, expected %0d",
                       l,
                       stats.lock_losses,
                       mirror[l].lock_losses
                       ));
      bw_report::check(allow_overflows || stats.overflows == 0, $sformatf(
                       "link %0d: %0d receiver overflows", l, stats.overflows));
      bw_report::check(stats.timeouts == model.timeouts[l], $sformatf(
                       "link %0d: SNAP_TIMEOUTS %0d, expected %0d", l, stats.timeouts,
                       model.timeouts[l]));
      bw_report::check(stats.locked == mirror[l].locked, $sformatf(
                       "link %0d: locked %0d, expected %0d", l, stats.locked, mirror[l].locked));
    end
  endtask

  // Take the outcome counters as the base of the next run. Call it after a
  // drained run has been checked and before any word of the next one.
  task note_run_base();
    for (int l = 0; l < 24; l++) rc.read_link_stats(l, run_base[l]);
    first_run_hit = model.hits.size();
  endtask

  // Check that every slice of the run was emitted once, and the buffer is whole
  task check_run_complete();
    bit [31:0] used;
    bit [31:0] free;
    bit [31:0] lost;
    bw_run_info run;
    run = model.run;
    for (int k = 0; k <= run.newest; k++)
      bw_report::check(run.seen.exists(k), $sformatf("slice %0d was never emitted", run.first_id + k
                       ));
    $display("[%0d] %s: %0d of %0d slices emitted, %0d hit items", clock.cycle, name, run.records,
             run.newest + 1, scoreboard.hit_items);
    $display("[%0d] %s: closed by watermark %0d, depth %0d, forced %0d, stop %0d", clock.cycle, name,
             close_count(CLOSE_WATERMARK), close_count(CLOSE_DEPTH), close_count(CLOSE_FORCED),
             close_count(CLOSE_STOP));
    scoreboard.check_close_delays(run);
    $display("[%0d] %s: worst record start %0d cycles after its slice could close (slice %0d)",
             clock.cycle, name, scoreboard.worst_close_delay,
             run.first_id + scoreboard.worst_close_delay_slice);
    rc.read(RegPagesUsed, used);
    rc.read(RegPagesFree, free);
    rc.read(RegPagesLost, lost);
    bw_report::check(used + free + lost == 8192, $sformatf(
                     "pages used %0d + free %0d + lost %0d is not 8192", used, free, lost));
    bw_report::check(lost == 0, $sformatf("%0d pages lost", lost));
  endtask

  function int unsigned close_count(bw_close_e reason);
    return scoreboard.closes.exists(reason) ? scoreboard.closes[reason] : 0;
  endfunction

  // Require that no slice closed by window depth or force, and that the given
  // links lost no hit as stale
  task check_watermark_closure(bit [23:0] links);
    tb_link_stats_t stats;
    bw_report::check(
        close_count(CLOSE_WATERMARK) > 0 && close_count(CLOSE_DEPTH) == 0 &&
                     close_count(CLOSE_FORCED) == 0, $sformatf(
        "closed by watermark %0d, depth %0d, forced %0d: expected watermark closes only",
        close_count(CLOSE_WATERMARK),
        close_count(CLOSE_DEPTH),
        close_count(CLOSE_FORCED)
        ));
    for (int l = 0; l < 24; l++) begin
      if (!links[l]) continue;
      rc.read_link_stats(l, stats);
      bw_report::check(stats.stale == 0, $sformatf(
                       "link %0d: %0d stale hits under watermark closure", l, stats.stale));
    end
  endtask

  // Compare DEAD_LINKS with the model, away from any link's timeout or return
  task check_dead_links(bit [23:0] expected);
    bit [31:0] value;
    rc.read(RegDeadLinks, value);
    bw_report::check(model.dead_links() == expected, $sformatf(
                     "model: links %06h dead, the test expects %06h", model.dead_links(), expected
                     ));
    bw_report::check(value[23:0] == expected && value[31:24] == 0, $sformatf(
                     "DEAD_LINKS %08h, expected %06h", value, expected));
  endtask

  // Stage a set, start a run and start the links
  task start_run(tb_param_set_t set, tb_time_t start_time, bit [31:0] first_id,
                 bit keep_clock = 0);
    bit accepted;
    int unsigned reason;
    rc.stage_set(set);
    rc.run_start(start_time, first_id, accepted, reason, 32'h1, keep_clock);
    follow_run_start(accepted, reason, start_time);
  endtask

  // Finish a START that a test wrote itself
  task settle_run_start(tb_time_t start_time, bit [31:0] first_id,
                        longint unsigned start_cycle, bit keep_clock = 0);
    bit accepted;
    int unsigned reason;
    rc.run_start_settle(start_time, first_id, start_cycle, accepted, reason, keep_clock);
    follow_run_start(accepted, reason, start_time);
  endtask

  protected function void follow_run_start(bit accepted, int unsigned reason,
                                           tb_time_t start_time);
    bw_report::check(accepted, $sformatf("run start refused with reason %0d", reason));
    local_offset = 0;
    load_pending = 0;
    start_links(start_time);
  endfunction

  // Stop the run and tell the model which slice the block opened last. The
  // model opens a slice as soon as an item beyond the window arrives, which
  // can be ahead of the block when STOP lands.
  task stop_at_block_newest();
    bit [31:0] newest;
    rc.run_stop();
    rc.read(RegNewestSlice, newest);
    bw_report::check(model.run != null && int'(newest - model.run.first_id) <= model.run.newest,
                     $sformatf("NEWEST_SLICE %08h after STOP, beyond the model's slices", newest));
    if (model.run != null) model.stopped_at_newest(int'(newest - model.run.first_id));
  endtask

  // Quiesce, stop, drain and check everything the run left behind
  task stop_and_check(int unsigned drain_polls = 2000);
    quiesce_links();
    rc.run_stop();
    rc.wait_drained(drain_polls);
    check_run_complete();
    check_counters();
  endtask

  // Require that every hit sent after the run start was placed. Under admission
  // control a hit whose slice closed by force or depth around it may be stale.
  function void check_no_loss(bit allow_admission_stale = 0);
    int unsigned lost;
    int unsigned total;
    int unsigned may_be_stale;
    foreach (model.hits[i]) begin
      if (model.hits[i].generation != model.generation || model.hits[i].slice_index < 0) continue;
      if (!model.in_mask(model.hits[i].slice_index, model.hits[i].link)) continue;
      if (model.hits[i].start_either && !model.hits[i].found) continue;
      total++;
      if (!model.hits[i].found && allow_admission_stale &&
          !model.must_place(model.hits[i].slice_index, model.hits[i].commit_cycle,
                            model.hits[i].link)) begin
        may_be_stale++;
        continue;
      end
      if (!model.hits[i].found) begin
        lost++;
        if (lost <= 10)
          bw_report::error(
              $sformatf(
              "link %0d hit at %0h was not placed", model.hits[i].link, model.hits[i].tick_time));
      end
    end
    if (allow_admission_stale)
      $display("[%0d] %s: %0d of %0d hits not placed in slices closed by force or depth",
               clock.cycle, name, may_be_stale, total);
    bw_report::check(lost == 0, $sformatf("%0d of %0d hits lost", lost, total));
  endfunction

  // Only the page ready queue may hold pages while no run is active
  task check_pages_idle();
    bit [31:0] used;
    bit [31:0] free;
    rc.read(RegPagesUsed, used);
    rc.read(RegPagesFree, free);
    bw_report::check(used <= 16 && used + free == 8192, $sformatf(
                     "PAGES_USED %0d and PAGES_FREE %0d with no run", used, free));
  endtask

  // Note the counters and hits a run left, for the gains of the next run
  task note_counters(output tb_link_stats_t baseline[24], output int unsigned sent_before[24],
                     output int first_hit);
    for (int l = 0; l < 24; l++) begin
      rc.read_link_stats(l, baseline[l]);
      sent_before[l] = mirror[l].hits;
    end
    first_hit = model.hits.size();
  endtask

  // Compare the counters gained since a snapshot with the hits the model kept
  // from the given one on, because only a core reset clears the counters
  task check_counter_gain(tb_link_stats_t baseline[24], int unsigned sent_before[24],
                          int first_hit);
    tb_link_stats_t stats;
    int unsigned placed[24];
    int unsigned lost;
    for (int i = first_hit; i < model.hits.size(); i++) begin
      tb_hit_t hit;
      hit = model.hits[i];
      if (hit.found) placed[hit.link]++;
      else if (hit.slice_index >= 0 && model.in_mask(hit.slice_index, hit.link) &&
               model.must_place(hit.slice_index, hit.commit_cycle, hit.link))
        lost++;
    end
    bw_report::check(lost == 0, $sformatf("%0d hits of the later run never emitted", lost));
    for (int l = 0; l < 24; l++) begin
      rc.read_link_stats(l, stats);
      bw_report::check(stats.hits - baseline[l].hits == mirror[l].hits - sent_before[l],
                       $sformatf("link %0d: SNAP_HITS rose by %0d, %0d hits sent", l,
                                 stats.hits - baseline[l].hits, mirror[l].hits - sent_before[l]));
      bw_report::check(stats.placed - baseline[l].placed == placed[l], $sformatf(
                       "link %0d: SNAP_PLACED rose by %0d, %0d hits seen in records", l,
                       stats.placed - baseline[l].placed, placed[l]));
      bw_report::check(stats.overflows == 0, $sformatf("link %0d: %0d receiver overflows", l,
                                                       stats.overflows));
    end
  endtask

  // With no slice holding a page, only the 16 pages of the ready queue count as used
  task check_pages_returned(string when);
    bit [31:0] used;
    bit [31:0] free;
    bit [31:0] lost;
    rc.read(RegPagesUsed, used);
    rc.read(RegPagesFree, free);
    rc.read(RegPagesLost, lost);
    $display("[%0d] %s: %s: PAGES_USED %0d, PAGES_FREE %0d, PAGES_LOST %0d", clock.cycle, name,
             when, used, free, lost);
    bw_report::check(used == 16 && free == 8176 && lost == 0, $sformatf(
                     "%s: PAGES_USED %0d, PAGES_FREE %0d, PAGES_LOST %0d, expected 16, 8176 and 0",
                     when, used, free, lost));
  endtask

  // Print the verdict as the last line
  function void finish();
    if (bw_report::errors == 0 && bw_report::checks > 0 && bw_sva_pkg::failures == 0) begin
      $display("[%0d] %s: %0d checks, %0d records, %0d hits accepted", clock.cycle, name,
               bw_report::checks, scoreboard.records, model.hits.size());
      $display("TEST PASSED: %s", name);
      $finish;
    end else begin
      $fatal(1, "%s: %0d errors in %0d checks", name, bw_report::errors, bw_report::checks);
    end
  endfunction
endclass
