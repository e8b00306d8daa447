// Whole frames sent at the PHY's peak rate as hold falls

`timescale 1ps / 1ps

module tb_top_hold_release_burst;
  import bw_tb_pkg::*;

  localparam string Name = "tb_top_hold_release_burst";
  localparam int unsigned SliceTicks = 256;
  localparam bit [31:0] FirstId = 32'd1200;
  localparam tb_time_t StartTime = 48'h0000_0C00_0000;
  localparam int unsigned IdleTicks = 2;
  localparam int unsigned FillTicks = 220;
  localparam int unsigned FrameHits[2] = '{16, 4};
  localparam int unsigned BurstHits = 20;

  bw_tb_harness harness ();

  bw_env env;
  bw_adm_monitor adm;

  // Bursts sent, one per link, at the first fall of its hold after the stall
  bit watch_falls;
  bit [23:0] burst_sent;
  tb_time_t burst_time[24];
  longint unsigned burst_cycle[24];
  int unsigned bursts;

  // Queue the largest burst a front end may send, a frame of 16 hits and one of
  // 4 hits (24 words), at its current tick. The link is quiet, so at most an
  // idle or two are queued before it, and its credit allows 24 words at once.
  function automatic void send_burst(int unsigned link);
    tb_time_t frame_time;
    int unsigned index;
    frame_time = env.clock.now - env.fe[link].latency;
    index = 0;
    foreach (FrameHits[f]) begin
      bit [31:0] frame_words[$];
      bit [15:0] crc;
      frame_words.push_back({4'hA, 4'h0, frame_time[23:0]});
      for (int i = 0; i < FrameHits[f]; i++) begin
        frame_words.push_back({8'd0, 5'd0, burst_payload(link, index)});
        index++;
      end
      crc = 16'hFFFF;
      foreach (frame_words[i]) crc = tb_crc16_word(crc, frame_words[i]);
      frame_words.push_back({4'hE, 7'd0, 5'(FrameHits[f]), crc});
      foreach (frame_words[i]) begin
        tb_word_t word;
        word.data = frame_words[i];
        word.ctrl = (i == 0) || (i == frame_words.size() - 1);
        word.release_cycle = env.clock.cycle;
        env.fe[link].words.push_back(word);
      end
    end
    burst_time[link] = frame_time;
    burst_cycle[link] = env.clock.cycle;
    burst_sent[link] = 1;
    bursts++;
  endfunction

  function automatic bit [18:0] burst_payload(int unsigned link, int unsigned index);
    return {3'b101, 5'(link), 6'h15, 5'(index)};
  endfunction

  // Send the burst in the cycle the link's hold is first seen low, the worst
  // case the receiver hold rule must cover. The watch runs before the
  // environment drives the links in that cycle, so the burst's first word goes
  // out in it.
  class fall_watch extends bw_env_hook;
    bit [23:0] last_hold;

    virtual function void before_step(bw_env env);
      if (watch_falls) begin
        for (int l = 0; l < 24; l++)
        if (last_hold[l] && !env.phy.hold[l] && !burst_sent[l]) send_burst(l);
      end
      last_hold = env.phy.hold;
    endfunction
  endclass

  // Join the watch from a process of its own, declared ahead of the test's.
  // Static processes take their random seeds in the order they are declared,
  // so this keeps the test's draws for each seed.
  initial begin
    fall_watch watch;
    wait (env != null);
    watch = new();
    env.add_hook(watch);
  end

  initial begin
    tb_param_set_t set;
    int unsigned found;
    int unsigned missing;
    longint unsigned released_cycle;
    bit [31:0] status;
    int unsigned hold_kept_reads;
    int unsigned status_reads;
    longint unsigned blocked_words[24];
    static longint unsigned fewest_waiting = 1000;
    bit [31:0] newest;
    tb_time_t blocked_start;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    adm.expect_overload = 1;
    adm.expect_hold = 1;

    // Fail on any receiver overflow, because every burst must find room, and
    // keep the serializers' own beat rate
    adm.start_hold_run(1_500_000, .beats_per_15(0), .overflows(0));

    // Moderate traffic on every link, with a 24-word burst allowance, no gaps
    // and an idle every 2 ticks
    set = adm.hold_set(SliceTicks, 2);
    env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0, 2);
    env.set_skew(8, 1);
    foreach (env.fe[l]) begin
      env.fe[l].burst_words = 24;
      env.fe[l].gap_chance = 0.0;
      env.fe[l].idle_interval = IdleTicks;
    end
    env.start_run(set, StartTime, FirstId);
    adm.run_ticks(5 * SliceTicks, 200);

    // Send idles only until the records with hits have left, then stall every
    // uplink until no slot is left for the next slice
    foreach (env.fe[l]) env.fe[l].quiet = 1;
    adm.run_ticks(8 * SliceTicks, 200);
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 1;
    $display("[%0d] %s: every uplink in XOFF", env.clock.cycle, Name);
    do begin
      adm.run_ticks(16, 16);
      env.rc.read(RegNewestSlice, newest);
      blocked_start = env.model.slice_start(int'(newest - FirstId) + 1);
    end while (env.clock.now < blocked_start + 16 && env.clock.cycle < 900_000);
    $display("[%0d] %s: slice %0d cannot open, its start %0h passed", env.clock.cycle, Name,
             newest + 1, blocked_start);
    bw_report::check(adm.hold_rises != 0, "fe_hold did not rise before the window stopped");

    // Let the waiting idles fill the receivers to about 110 of their 128 entries,
    // well inside the slice that cannot open, leaving room for the idles that
    // come before the window moves again. The full receivers keep every link
    // held long after overload clears, and a hold that fell with the overload
    // would let a 24-word burst overflow them.
    while (env.clock.now < blocked_start) adm.run_ticks(1, 1);
    foreach (env.fe[l]) blocked_words[l] = env.link_words[l];
    while (env.clock.now < blocked_start + FillTicks) adm.run_ticks(1, 1);
    foreach (env.fe[l]) begin
      blocked_words[l] = env.link_words[l] - blocked_words[l];
      if (blocked_words[l] < fewest_waiting) fewest_waiting = blocked_words[l];
    end
    $display("[%0d] %s: at least %0d words wait in every receiver", env.clock.cycle, Name,
             fewest_waiting);
    bw_report::check(fewest_waiting > 12, $sformatf(
                     "only %0d words wait in a receiver, so no burst can overflow it",
                     fewest_waiting));

    // Release the stall and answer each fall of hold with a whole frame
    watch_falls = 1;
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 0;
    released_cycle = env.clock.cycle;
    $display("[%0d] %s: XOFF released", env.clock.cycle, Name);

    // Overload clears first, and hold stays up while the receivers drain. Read
    // STATUS until hold falls or a few reads have shown it kept.
    status_reads = 0;
    do begin
      env.rc.read(bw_adm_reg::Status, status);
      status_reads++;
      if (status[17] && !status[16]) hold_kept_reads++;
    end while (status[17] && hold_kept_reads < 8 && status_reads < 400);
    $display("[%0d] %s: %0d of %0d STATUS reads show hold kept with overload clear",
             env.clock.cycle, Name, hold_kept_reads, status_reads);
    bw_report::check(hold_kept_reads != 0, "hold never outlasted overload after the stall");
    adm.run_ticks(3 * SliceTicks, 100);
    watch_falls = 0;
    $display("[%0d] %s: %0d bursts sent, links %06h", env.clock.cycle, Name, bursts, burst_sent);
    for (int l = 0; l < 24; l++)
    if (burst_sent[l])
      $display("[%0d] %s: link %0d hold fell %0d cycles after the release, frame at %0h",
               env.clock.cycle, Name, l, burst_cycle[l] - released_cycle, burst_time[l]);
    bw_report::check(bursts != 0 && (burst_sent & ~adm.hold_links_seen) == 0, $sformatf(
                     "bursts on links %06h, held links %06h", burst_sent, adm.hold_links_seen));

    // Resume hits for a few slices
    foreach (env.fe[l]) env.fe[l].quiet = 0;
    adm.run_ticks(20 * SliceTicks, 200);

    // Stop, drain and account for every hit
    adm.drain_hold_run();
    adm.check_hold_run(.judge(0), .frames_kept(0), .no_loss(0));

    // Every hit of every burst frame must be in its record
    foreach (env.model.hits[i]) begin
      tb_hit_t hit;
      hit = env.model.hits[i];
      if (hit.generation != env.model.generation || !burst_sent[hit.link]) continue;
      if (hit.tick_time != burst_time[hit.link] || hit.payload[18:16] != 3'b101 ||
          hit.payload[10:5] != 6'h15 || hit.payload[15:11] != 5'(hit.link))
        continue;
      if (hit.found) found++;
      else begin
        missing++;
        if (missing <= 8)
          bw_report::error($sformatf("link %0d burst hit %0d at %0h was lost", hit.link,
                                     hit.payload[4:0], hit.tick_time));
      end
    end
    $display("[%0d] %s: %0d burst hits placed, %0d lost", env.clock.cycle, Name, found, missing);
    bw_report::check(found + missing == bursts * BurstHits, $sformatf(
                     "%0d burst hits decoded, %0d sent", found + missing, bursts * BurstHits));
    bw_report::check(missing == 0, $sformatf("%0d burst hits lost", missing));
    env.finish();
  end
endmodule
