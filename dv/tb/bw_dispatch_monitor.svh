// Uplink assignment and worst latency monitor

// One record as the monitor keeps it
typedef struct {
  int unsigned uplink;
  bit is_event;
  bit [31:0] id;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  longint last_local_tick;
  bw_run_info run;
  bw_record record;
} tb_sent_record_t;

class bw_dispatch_monitor extends bw_env_hook;
  // A record that finds its uplink idle and out of XOFF leaves its header within this many
  // cycles of its assignment. The specification gives no figure. Headers were seen 37 cycles
  // after the close at most, so the bound leaves more than twice that.
  int unsigned header_latency_cycles = 100;

  // The block's tick can start a few cycles after the testbench's, and the last beat can wait
  // in the uplink's register slice, so WORST_LATENCY may differ by 2 ticks either way, as the
  // full-load runs allow.
  int unsigned latency_tolerance_ticks = 2;

  tb_sent_record_t sent[$];
  longint unsigned xoff_rise[4][$];
  longint unsigned xoff_fall[4][$];
  protected bit xoff_level[4];

  int unsigned judged;
  int unsigned judged_past_xoff;
  int unsigned judged_above_zero;
  int unsigned after_xoff_pulse;
  int unsigned wrong_uplink;
  int unsigned zero_records;
  longint highest_latency;

  protected longint unsigned clear_begin;
  protected longint unsigned clear_end;

  function void cycle(bw_env env);
    foreach (xoff_level[u]) begin
      if (env.up.xoff[u] && !xoff_level[u]) xoff_rise[u].push_back(env.clock.cycle);
      if (!env.up.xoff[u] && xoff_level[u]) xoff_fall[u].push_back(env.clock.cycle);
      xoff_level[u] = env.up.xoff[u];
    end
  endfunction

  function bit take_record(bw_env env, bw_record record);
    tb_sent_record_t entry;
    if (record.items.size() < 2) return 0;
    entry.uplink = record.uplink;
    entry.is_event = record.items[0][27:24] == 4'h1;
    entry.id = record.items[1];
    entry.first_cycle = record.first_cycle;
    entry.last_cycle = record.last_cycle;
    entry.last_local_tick = longint'(record.last_tick) + env.local_offset;
    entry.run = env.model.run;
    entry.record = record;
    sent.push_back(entry);
    return 0;
  endfunction

  // Tell whether XOFF of uplink u was high in any cycle from first to last
  function bit xoff_in(int unsigned u, longint unsigned first, longint unsigned last);
    foreach (xoff_rise[u][i]) begin
      longint unsigned fall;
      fall = (i < xoff_fall[u].size()) ? xoff_fall[u][i] : 64'hFFFF_FFFF_FFFF_FFFF;
      if (xoff_rise[u][i] <= last && fall > first) return 1;
    end
    return 0;
  endfunction

  // Tell whether uplink u carried, in or after the given cycle, a record that may have been
  // assigned before the slice record at index s. Later slice records of the same run were
  // assigned after it. Events form their own sequence, so they always count.
  protected function bit busy_from(int unsigned u, int s, longint unsigned from_cycle);
    foreach (sent[i]) begin
      if (i == s || sent[i].uplink != u || sent[i].last_cycle < from_cycle) continue;
      if (!sent[i].is_event && sent[s].run == sent[i].run &&
          tb_id_after(sent[i].id, sent[s].id))
        continue;
      return 1;
    end
    return 0;
  endfunction

  // Judge every slice record whose assignment can be placed. The record's own uplink must
  // have been idle and out of XOFF for the whole span before its header, so it was assigned
  // in that span. Any lower uplink that was idle and out of XOFF for the same span then
  // qualified and should have taken it.
  function void check_assignment(bw_env env);
    foreach (sent[s]) begin
      longint unsigned first;
      longint unsigned last;
      int unsigned u;
      u = sent[s].uplink;
      if (sent[s].is_event || sent[s].first_cycle < header_latency_cycles + 4) continue;
      first = sent[s].first_cycle - header_latency_cycles - 4;
      last = sent[s].first_cycle;
      if (xoff_in(u, last - 10, last - 1)) after_xoff_pulse++;
      if (xoff_in(u, first, last) || busy_from(u, s, first)) continue;
      judged++;
      for (int unsigned w = 0; w < u; w++) begin
        if (xoff_in(w, first, last)) continue;
        if (busy_from(w, s, first)) continue;
        wrong_uplink++;
        bw_report::error($sformatf(
                         "slice %0d went to uplink %0d at cycle %0d, but uplink %0d was idle and out of XOFF from cycle %0d",
                         sent[s].id, u, last, w, first));
        break;
      end
      if (u != 0) judged_above_zero++;
      for (int unsigned w = 0; w < u; w++)
      if (xoff_in(w, first, last)) begin
        judged_past_xoff++;
        break;
      end
    end
    $display(
        "[%0d] %s: %0d slice records judged for their uplink, %0d above uplink 0, %0d passing an uplink in XOFF, %0d headers within 10 cycles of an XOFF on their own uplink",
        env.clock.cycle, env.name, judged, judged_above_zero, judged_past_xoff, after_xoff_pulse);
    bw_report::check(wrong_uplink == 0, $sformatf("%0d records on a wrong uplink", wrong_uplink));
  endfunction

  // Latency of one record in ticks as WORST_LATENCY counts it, from the end of its slice or,
  // for an event, of the first slice its window covers
  protected function bit latency_of(bw_env env, int s, output longint latency);
    bw_trig_env trig;
    int k;
    tb_time_t slice_end;
    if (sent[s].run == null || sent[s].run != env.model.run) return 0;
    k = -1;
    if (!sent[s].is_event) k = int'(sent[s].id - sent[s].run.first_id);
    else if ($cast(trig, env))
      foreach (trig.events.triggers[i])
      if (trig.events.triggers[i].record == sent[s].record) k = trig.events.triggers[i].first_slice;
    if (k < 0) return 0;
    slice_end = env.model.slice_start(k) + env.model.set_of(k).slice_ticks;
    latency = sent[s].last_local_tick - longint'(slice_end);
    if (latency < 0) latency = 0;
    return 1;
  endfunction

  // Clear WORST_LATENCY and note the cycles around the write
  task clear_worst_latency(bw_env env);
    clear_begin = env.clock.cycle;
    env.rc.write(RegWorstLatency, 32'h0);
    clear_end = env.clock.cycle;
  endtask

  // Compare WORST_LATENCY with the records that ended since the clear. A record that ended
  // while either access was under way may or may not count.
  task check_worst_latency(bw_env env, string phase);
    bit [31:0] value;
    longint unsigned read_begin;
    longint unsigned read_end;
    longint lowest;
    longint highest;
    int unsigned counted;
    int unsigned unknown;
    int unsigned ahead;
    read_begin = env.clock.cycle;
    env.rc.read(RegWorstLatency, value);
    read_end = env.clock.cycle;
    lowest = 0;
    highest = 0;
    foreach (sent[s]) begin
      longint latency;
      if (sent[s].last_cycle < clear_begin || sent[s].last_cycle > read_end) continue;
      if (!latency_of(env, s, latency)) begin
        unknown++;
        continue;
      end
      if (latency == 0) ahead++;
      if (latency > highest) highest = latency;
      if (sent[s].last_cycle > clear_end + 4 && sent[s].last_cycle + 4 < read_begin) begin
        counted++;
        if (latency > lowest) lowest = latency;
      end
    end
    $display(
        "[%0d] %s: %s: WORST_LATENCY %0d ticks, %0d records give %0d to %0d, %0d of them count as zero",
        env.clock.cycle, env.name, phase, value, counted, lowest, highest, ahead);
    zero_records = ahead;
    highest_latency = highest;
    bw_report::check(unknown == 0, $sformatf("%s: %0d events with no trigger for their latency",
                                             phase, unknown));
    bw_report::check(
        longint'(value) + latency_tolerance_ticks >= lowest &&
                     longint'(value) <= highest + latency_tolerance_ticks,
        $sformatf("%s: WORST_LATENCY %0d ticks, expected %0d to %0d", phase, value, lowest, highest));
  endtask
endclass
