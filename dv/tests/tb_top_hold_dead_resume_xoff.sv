// Dead link resuming during a long XOFF stall under HOLD

`timescale 1ps / 1ps

module tb_top_hold_dead_resume_xoff;
  import bw_tb_pkg::*;

  localparam string Name = "tb_top_hold_dead_resume_xoff";
  localparam int unsigned SliceTicks = 64;
  localparam int unsigned Window = 8;
  localparam int unsigned LinkTimeout = 26_524;
  localparam int unsigned IdleTicks = 4;
  localparam int unsigned DeadLink = 5;
  localparam int unsigned XoffFromTicks = 2000;
  localparam int unsigned XoffTicks = 12_000;
  localparam int unsigned ResumeTicks = 5000;
  localparam int unsigned AfterTicks = 2000;
  localparam bit [31:0] FirstId = 32'd600;
  localparam tb_time_t StartTime = 48'h0000_2100_0000;

  // Watch the dead link's hold and idles once it resumes
  class resume_watch extends bw_env_hook;
    bit resumed;
    bit held;
    longint unsigned first_word_cycle;
    longint unsigned rise_cycle;
    int unsigned idles[24];

    virtual function void cycle(bw_env env);
      if (resumed && !held && env.phy.hold[DeadLink]) begin
        held = 1;
        rise_cycle = env.clock.cycle;
      end
    endfunction

    virtual function void word(bw_env env, int unsigned link, tb_word_t word);
      if (word.ctrl && word.data[31:28] == 4'h5) idles[link]++;
      if (link == DeadLink && !resumed) begin
        resumed = 1;
        first_word_cycle = env.clock.cycle;
      end
    endfunction
  endclass

  bw_tb_harness harness ();

  bw_env env;
  bw_adm_monitor adm;
  resume_watch watch;

  initial begin
    tb_param_set_t set;
    tb_link_stats_t stats;
    bit [31:0] newest;
    tb_time_t resume_tick;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    watch = new();
    env.add_hook(watch);
    adm.expect_overload = 1;
    adm.expect_hold = 1;
    adm.start_hold_run(700_000, LinkTimeout);

    // Idles only, one every 4 ticks, on every link but the silent one, which
    // sends 0.6 hits per tick once it resumes
    set = adm.hold_set(SliceTicks, Window);
    adm.hold_traffic();
    resume_tick = StartTime + ResumeTicks;
    foreach (env.fe[l]) begin
      env.fe[l].idle_interval = IdleTicks;
      env.fe[l].hold_by_last_word = 1;
    end
    env.fe[DeadLink].silence(0, resume_tick);
    $display("[%0d] %s: HOLD, %0d-tick slices, window %0d, idles every %0d ticks, link %0d silent until tick %0h, LINK_TIMEOUT %0d",
             env.clock.cycle, Name, SliceTicks, Window, IdleTicks, DeadLink, resume_tick,
             LinkTimeout);
    env.start_run(set, StartTime, FirstId);
    foreach (env.fe[l]) env.fe[l].quiet = (l != DeadLink);

    // The silent link is dead before the stall
    while (env.clock.now < StartTime + XoffFromTicks - 50) adm.run_ticks(50, 50);
    env.check_dead_links(24'(1) << DeadLink);

    // Stall every uplink until the slot ring runs out and the window empties
    while (env.clock.now < StartTime + XoffFromTicks) env.wait_ticks(1);
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 1;
    $display("[%0d] %s: every uplink in XOFF for %0d ticks", env.clock.cycle, Name, XoffTicks);
    while (env.clock.now < StartTime + XoffFromTicks + XoffTicks) adm.run_ticks(100, 100);
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 0;
    env.rc.read(RegNewestSlice, newest);
    $display("[%0d] %s: XOFF released, newest slice %0d, link %0d %s %0d cycles after its first word",
             env.clock.cycle, Name, newest, DeadLink, watch.held ? "held" : "not held",
             watch.held ? longint'(watch.rise_cycle) - longint'(watch.first_word_cycle) : 0);
    bw_report::check(watch.held, $sformatf("link %0d never held after it resumed", DeadLink));

    // Let the window catch up and run on
    adm.run_ticks(AfterTicks, 100);
    adm.check_caught_up(newest);
    env.check_dead_links('0);

    // Stop, drain and account for every hit
    adm.drain_hold_run();
    adm.check_hold_run(.judge(0));

    // Every frame of the resumed link is placed, and OVERFLOWS counts idles only
    env.rc.read_link_stats(DeadLink, stats);
    $display("[%0d] %s: link %0d: FRAMES %0d of %0d, HITS %0d of %0d, PLACED %0d, STALE %0d, OVERFLOWS %0d with %0d idles sent",
             env.clock.cycle, Name, DeadLink, stats.frames, env.mirror[DeadLink].frames,
             stats.hits, env.mirror[DeadLink].hits, stats.placed, stats.stale, stats.overflows,
             watch.idles[DeadLink]);
    bw_report::check(stats.placed == env.mirror[DeadLink].hits, $sformatf(
                     "link %0d: %0d of %0d hits placed", DeadLink, stats.placed,
                     env.mirror[DeadLink].hits));
    for (int l = 0; l < 24; l++) begin
      env.rc.read_link_stats(l, stats);
      bw_report::check(stats.overflows <= watch.idles[l], $sformatf(
                       "link %0d: OVERFLOWS %0d with %0d idles sent", l, stats.overflows,
                       watch.idles[l]));
    end
    env.finish();
  end
endmodule
