// Environment for triggered-mode tests

localparam bit [11:0] RegTrigAccepted = 12'h1D0;
localparam bit [11:0] RegTrigLate = 12'h1D4;
localparam bit [11:0] RegTrigOverflowed = 12'h1D8;
localparam bit [11:0] RegTrigIgnored = 12'h1DC;
localparam int IrqTriggerDropped = 10;

class bw_trig_env extends bw_env;
  bw_timing_model timing;
  bw_event_model events;

  function new(string name, virtual bw_phy_if phy, virtual bw_uplink_if up,
               virtual bw_timing_if tim, virtual bw_apb_if apb, virtual bw_ctl_if ctl);
    super.new(name, phy, up, tim, apb, ctl);
    timing = new(tim, clock);
    events = new(model, clock);
  endfunction

  // Let the timing model drive the stream and tell the event model
  protected virtual function void drive_timing();
    tb_trigger_msg_t message;
    timing.enabled = timing_enabled;
    timing.time_interval = time_interval;
    if (timing.step(message)) events.trigger_sent(message);
    events.tick();
  endfunction

  // Send event records to the event model and slice records to the scoreboard
  protected virtual function void take_record(bw_record record);
    if (record.items.size() != 0 && record.items[0][27:24] == 4'h1) events.add(record);
    else begin
      events.check_slice_record(record);
      scoreboard.add(record);
    end
  endfunction

  task core_reset(int unsigned cycles);
    super.core_reset(cycles);
    events.core_reset();
    timing.restart();
  endtask

  task start_run(tb_param_set_t set, tb_time_t start_time, bit [31:0] first_id);
    timing.restart();
    super.start_run(set, start_time, first_id);
    if (model.run != null) events.run_started(model.run.start_cycle);
  endtask

  // Write TRIGGER_LATENCY and report whether it was refused
  task set_trigger_latency(int unsigned value, output bit refused);
    bit [31:0] unused;
    rc.access(1'b1, RegTriggerLatency, value, 4'hF, unused, refused);
    if (!refused) events.trigger_latency = value;
    $display("[%0d] %s: TRIGGER_LATENCY %0d %s", clock.cycle, name, value,
             refused ? "refused" : "written");
  endtask

  // Queue a trigger and wait until the timing stream has sent it
  task send_trigger(tb_time_t trigger_time);
    timing.schedule(trigger_time, clock.cycle);
    wait_triggers_sent();
  endtask

  task wait_triggers_sent();
    while (timing.queued() != 0) @(posedge phy.clk);
    repeat (8) @(posedge phy.clk);
  endtask

  // Wait until local time has passed a tick
  task wait_until(tb_time_t tick);
    while (clock.now < tick) @(posedge phy.clk);
  endtask

  // Compare the trigger counters and interrupt cause 10 with the model.
  // A trigger whose pending count the bounds left open, and that would have
  // been ignored, leaves no event, so it may count as overflowed or ignored.
  task check_trigger_counters();
    bit [31:0] value[4];
    bit [31:0] irq;
    int unsigned either;
    int unsigned dropped;
    string names[4];
    events.resolve_all();
    either = events.overflowed_or_ignored;
    names = '{"TRIG_ACCEPTED", "TRIG_LATE", "TRIG_OVERFLOWED", "TRIG_IGNORED"};
    for (int i = 0; i < 4; i++) rc.read(RegTrigAccepted + 12'(4 * i), value[i]);
    bw_report::check(value[0] == events.accepted, $sformatf(
                     "%s %0d, expected %0d", names[0], value[0], events.accepted));
    bw_report::check(value[1] == events.late, $sformatf(
                     "%s %0d, expected %0d", names[1], value[1], events.late));
    bw_report::check(value[2] >= events.overflowed && value[2] <= events.overflowed + either,
                     $sformatf(
                     "%s %0d, expected %0d to %0d", names[2], value[2], events.overflowed,
                     events.overflowed + either
                     ));
    bw_report::check(value[3] >= events.ignored && value[3] <= events.ignored + either &&
                     value[2] + value[3] == events.overflowed + events.ignored + either,
                     $sformatf(
                     "%s %0d, expected %0d to %0d with %0d overflowed",
                     names[3],
                     value[3],
                     events.ignored,
                     events.ignored + either,
                     value[2]
                     ));
    rc.read(RegIrqStatus, irq);
    dropped = events.late + (either != 0 ? value[2] : events.overflowed);
    bw_report::check(irq[IrqTriggerDropped] == (dropped != 0), $sformatf(
                     "IRQ_STATUS %08h with %0d triggers late or overflowed", irq, dropped));
    $display("[%0d] %s: triggers accepted %0d, late %0d, overflowed %0d, ignored %0d", clock.cycle,
             name, value[0], value[1], value[2], value[3]);
    $display("[%0d] %s: overflow check exact for %0d admitted and %0d dropped, %0d from the events",
             clock.cycle, name, events.admitted_by_bounds, events.overflowed_by_bounds,
             events.decided_by_stream);
  endtask

  // Compare every link's hit outcomes, with triggered hits judged by the events
  task check_link_outcomes();
    tb_link_stats_t stats;
    int unsigned placed[24];
    int unsigned placed_or_stale[24];
    int unsigned stale[24];
    int unsigned masked[24];
    int unsigned masked_or_stale[24];
    int unsigned prerun[24];
    bw_run_info run;
    run = model.run;

    // Classify every hit of this reset generation
    foreach (model.hits[i]) begin
      tb_hit_t hit;
      int k;
      hit = model.hits[i];
      if (hit.generation != model.generation) continue;
      k = hit.slice_index;
      if (k == -1) prerun[hit.link]++;
      else if (k == -2) begin
        if (hit.tick_time < run.start_time) prerun[hit.link]++;
        else stale[hit.link]++;
      end else if (k > run.newest) masked[hit.link]++;
      else if (!model.in_mask(k, hit.link)) begin
        if (model.must_place(k, hit.commit_cycle)) masked[hit.link]++;
        else masked_or_stale[hit.link]++;
      end else if (model.set_of(k).mode == 1'b0 || events.hit_state.exists(i)) begin
        if (hit.found) placed[hit.link]++;
        else begin
          stale[hit.link]++;
          if (model.must_place(k, hit.commit_cycle))
            bw_report::error($sformatf(
                             "link %0d hit at %0h of slice %0d was never sent",
                             hit.link,
                             hit.tick_time,
                             run.first_id + k
                             ));
        end
      end else if (model.must_place(k, hit.commit_cycle)) placed[hit.link]++;
      else placed_or_stale[hit.link]++;
    end

    // Read each link's snapshot and compare
    for (int l = 0; l < 24; l++) begin
      int unsigned outcomes;
      int unsigned either;
      rc.read_link_stats(l, stats);
      outcomes = stats.placed + stats.stale + stats.masked + stats.truncated + stats.prerun;
      either = placed_or_stale[l] + masked_or_stale[l];
      bw_report::check(stats.hits == mirror[l].hits && outcomes == stats.hits, $sformatf(
                       "link %0d: SNAP_HITS %0d, outcomes %0d, hits sent %0d",
                       l,
                       stats.hits,
                       outcomes,
                       mirror[l].hits
                       ));
      bw_report::check(stats.frames == mirror[l].frames && stats.overflows == 0, $sformatf(
                       "link %0d: SNAP_FRAMES %0d, expected %0d, %0d overflows",
                       l,
                       stats.frames,
                       mirror[l].frames,
                       stats.overflows
                       ));
      bw_report::check(stats.prerun == prerun[l] && stats.truncated == 0, $sformatf(
                       "link %0d: SNAP_PRERUN %0d, expected %0d, SNAP_TRUNCATED %0d",
                       l,
                       stats.prerun,
                       prerun[l],
                       stats.truncated
                       ));
      bw_report::check(stats.placed >= placed[l] && stats.placed <= placed[l] + placed_or_stale[l],
                       $sformatf(
                       "link %0d: SNAP_PLACED %0d, expected %0d to %0d",
                       l,
                       stats.placed,
                       placed[l],
                       placed[l] + placed_or_stale[l]
                       ));
      bw_report::check(stats.stale >= stale[l] && stats.stale <= stale[l] + either, $sformatf(
                       "link %0d: SNAP_STALE %0d, expected %0d to %0d",
                       l,
                       stats.stale,
                       stale[l],
                       stale[l] + either
                       ));
      bw_report::check(
          stats.masked >= masked[l] && stats.masked <= masked[l] + masked_or_stale[l], $sformatf(
          "link %0d: SNAP_MASKED %0d, expected %0d to %0d",
          l,
          stats.masked,
          masked[l],
          masked[l] + masked_or_stale[l]
          ));
    end
  endtask

  // Every streaming slice sent once, no triggered slice sent, the buffer whole
  task check_slices_complete();
    bit [31:0] used;
    bit [31:0] free;
    bit [31:0] lost;
    int streaming;
    int triggered;
    bw_run_info run;
    run = model.run;
    for (int k = 0; k <= run.newest; k++) begin
      if (model.set_of(k).mode == 1'b0) begin
        streaming++;
        bw_report::check(run.seen.exists(k), $sformatf(
                         "streaming slice %0d was never sent", run.first_id + k));
      end else triggered++;
    end
    $display("[%0d] %s: %0d streaming slices, %0d triggered slices, %0d events, %0d event hits",
             clock.cycle, name, streaming, triggered, events.events, events.event_hit_items);
    rc.read(RegPagesUsed, used);
    rc.read(RegPagesFree, free);
    rc.read(RegPagesLost, lost);
    bw_report::check(used + free + lost == 8192 && lost == 0 && used <= 16, $sformatf(
                     "pages used %0d, free %0d, lost %0d after the run drained", used, free, lost));
  endtask

  // Every hit of the run placed: in its slice record, or in every event whose window holds it
  function void check_no_loss_events();
    int unsigned lost;
    int unsigned streaming;
    int unsigned in_events;
    int unsigned outside;
    foreach (model.hits[i]) begin
      tb_hit_t hit;
      hit = model.hits[i];
      if (hit.generation != model.generation || hit.slice_index < 0) continue;
      if (hit.slice_index > model.run.newest || !model.in_mask(hit.slice_index, hit.link)) continue;
      if (model.set_of(hit.slice_index).mode == 1'b0) streaming++;
      else if (events.hit_state.exists(i)) in_events++;
      else begin
        outside++;
        continue;
      end
      if (!hit.found) begin
        lost++;
        if (lost <= 10)
          bw_report::error($sformatf(
                           "link %0d hit at %0h of slice %0d was not placed",
                           hit.link,
                           hit.tick_time,
                           model.run.first_id + hit.slice_index
                           ));
      end
    end
    bw_report::check(lost == 0, $sformatf("%0d hits lost", lost));
    $display("[%0d] %s: %0d hits in slice records, %0d in events, %0d in no event window",
             clock.cycle, name, streaming, in_events, outside);
  endfunction

  // Quiesce, stop, drain and check slices, events and counters
  task stop_and_check_events(int unsigned drain_polls = 2000);
    quiesce_links();
    rc.run_stop();
    rc.wait_drained(drain_polls);
    events.check_run_end();
    check_slices_complete();
    check_link_outcomes();
    check_trigger_counters();
  endtask
endclass
