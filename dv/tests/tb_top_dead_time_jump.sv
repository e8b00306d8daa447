// TIME jumps in both directions while a link is silent

`timescale 1ps / 1ps

module tb_top_dead_time_jump;
  import bw_tb_pkg::*;

  localparam int unsigned SilentLink = 9;
  localparam int unsigned SilentLag = 400;
  localparam int unsigned JumpTicks = 3000;
  localparam int unsigned SmallestTimeout = 26_524;

  // Cycles around the model's death cycle at which DEAD_LINKS must still read live and
  // already read dead, beyond the 3 cycles of the tracker and the reload of local time
  localparam int unsigned DeathMarginCycles = 200;

  bw_tb_harness harness ();

  bw_env env;

  // Read DEAD_LINKS shortly before and after the cycle the model gives for the silent
  // link's death, which its age sets ahead of its silence limit
  task automatic check_death(int unsigned round);
    longint unsigned due;
    longint unsigned age_due;
    due = env.model.dead_from(SilentLink);
    age_due = longint'(env.model.run.age_origin[SilentLink]) + SmallestTimeout;
    $display("[%0d] link %0d due dead at cycle %0d, by age at %0d, last word at %0d",
             env.clock.cycle, SilentLink, due, age_due, env.model.last_word_cycle[SilentLink]);
    bw_report::check(due == age_due && due > env.model.last_word_cycle[SilentLink] + 2000,
                     $sformatf("silence %0d: the age does not set the death", round));
    while (env.clock.cycle + DeathMarginCycles < due) env.wait_cycles(1);
    env.check_dead_links(24'h00_0000);
    while (env.clock.cycle < due + DeathMarginCycles) env.wait_cycles(1);
    env.check_dead_links(24'h1 << SilentLink);
    bw_report::check(env.model.timeouts[SilentLink] == round, $sformatf(
                     "link %0d timed out %0d times after silence %0d", SilentLink,
                     env.model.timeouts[SilentLink], round));
  endtask

  initial begin
    tb_param_set_t set;
    tb_time_t silent_from;
    tb_link_stats_t stats;
    int unsigned others;
    int unsigned others_lost;

    env = new("tb_top_dead_time_jump", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 900_000;
    env.start();

    // Use a window of 2,560 ticks, longer than a silent link holds a slice
    set = tb_default_set();
    set.slice_ticks = 160;
    set.window = 16;
    set.low = 5000;
    set.high = 7000;
    env.set_traffic(24'hFF_FFFF, 20.0, 1.0, 20.0, 1.0);
    env.set_skew(200, 2);
    env.fe[SilentLink].latency = SilentLag;
    env.rc.set_link_timeout(SmallestTimeout);
    env.start_run(set, 48'h0000_0900_0000, 32'd0);
    env.wait_ticks(1000);

    // Silence the link, then move local time 3,000 ticks ahead of the front ends
    silent_from = env.clock.now;
    env.fe[SilentLink].silence(silent_from, silent_from + 3500);
    env.wait_ticks(100);
    env.time_jump = JumpTicks;
    $display("[%0d] link %0d silent from tick %0h, TIME messages %0d ticks ahead",
             env.clock.cycle, SilentLink, silent_from, JumpTicks);
    check_death(1);

    // Bring local time back to the front ends, and let the link resume and be readmitted
    env.time_jump = 0;
    env.wait_ticks(3500 + 600);
    env.check_dead_links(24'h00_0000);

    // Silence it again, then move local time 3,000 ticks behind the front ends
    silent_from = env.clock.now;
    env.fe[SilentLink].silence(silent_from);
    env.wait_ticks(100);
    env.time_jump = -longint'(JumpTicks);
    $display("[%0d] link %0d silent from tick %0h, TIME messages %0d ticks behind",
             env.clock.cycle, SilentLink, silent_from, JumpTicks);
    check_death(2);
    env.time_jump = 0;

    // Run on, then check every record and counter
    env.wait_ticks(10 * set.slice_ticks);
    env.stop_and_check();
    env.check_watermark_closure(24'hFF_FFFF & ~(24'h1 << SilentLink));
    env.rc.read_link_stats(SilentLink, stats);
    bw_report::check(stats.timeouts == 2, $sformatf(
                     "link %0d SNAP_TIMEOUTS %0d, expected 2", SilentLink, stats.timeouts));

    // Every hit of the other links placed. The silent link resumes 400 ticks behind
    // slices the live links have closed, so its first hits after the return are stale.
    foreach (env.model.hits[i]) begin
      if (env.model.hits[i].link == SilentLink || env.model.hits[i].slice_index < 0) continue;
      others++;
      if (!env.model.hits[i].found) others_lost++;
    end
    bw_report::check(others > 10_000 && others_lost == 0, $sformatf(
                     "%0d of %0d hits of the live links not placed", others_lost, others));
    env.finish();
  end
endmodule
