// Lock loss with a lasting resend

`timescale 1ps / 1ps

module tb_top_dead_resend;
  import bw_tb_pkg::*;

  localparam int unsigned ResendLink = 5;
  localparam int unsigned ResendTicks = 1000;
  localparam int unsigned SmallestTimeout = 26_524;

  bw_tb_harness harness ();

  function automatic bit busy_links(bw_env env);
    foreach (env.fe[l]) if (env.fe[l].words.size() != 0) return 1;
    return 0;
  endfunction

  initial begin
    bw_env env;
    tb_param_set_t set;
    tb_link_stats_t stats;
    longint least_age;
    int unsigned polls;

    env = new("tb_top_dead_resend", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 1_200_000;
    env.start();

    // Use a window of 3,072 ticks, so a link 2,200 ticks behind holds every slice
    // it has not passed and no slice closes by depth
    set = tb_default_set();
    set.window = 12;
    set.low = 5000;
    set.high = 7000;
    env.set_traffic(24'hFF_FFFF, 20.0, 1.0, 20.0, 1.0);
    env.set_skew(200, 2);
    env.fe[ResendLink].latency = 1200;
    env.rc.write(RegIrqEnable, 32'h0000_0100);
    env.start_run(set, 48'h0000_0700_0000, 32'd0);
    env.wait_ticks(6 * 256);

    // Lose lock and resend from 1,000 ticks back for good. The hits of the resent
    // interval are left out, so every hit the link sends lies past its newest slice.
    $display("[%0d] link %0d loses lock and resends from %0d ticks back", env.clock.cycle,
             ResendLink, ResendTicks);
    env.fe[ResendLink].rewind(ResendTicks);
    env.fe[ResendLink].quiet = 1;
    env.wait_ticks(ResendTicks);
    env.fe[ResendLink].quiet = 0;

    // Write the timeout down to the smallest value while the link's age is above it
    env.rc.set_link_timeout(SmallestTimeout);
    least_age = env.model.link_age(ResendLink, env.clock.cycle);
    $display("[%0d] link %0d age %0d cycles at a timeout of %0d", env.clock.cycle, ResendLink,
             least_age, SmallestTimeout);

    // Keep the age above the timeout while the link keeps sending
    for (polls = 0; polls < 20; polls++) begin
      longint age;
      env.wait_ticks(400);
      age = env.model.link_age(ResendLink, env.clock.cycle);
      if (age < least_age) least_age = age;
      env.check_dead_links(24'h00_0000);
    end
    $display("[%0d] link %0d age never below %0d cycles over %0d polls", env.clock.cycle,
             ResendLink, least_age, polls);
    bw_report::check(least_age >= SmallestTimeout, $sformatf(
                     "link %0d age fell to %0d cycles, below the timeout", ResendLink, least_age));

    // Stop while the links still send idles, because a drain in silence would kill
    // the resending link once its silence reached the limit
    foreach (env.fe[l]) env.fe[l].quiet = 1;
    do env.wait_ticks(4); while (busy_links(env));
    env.wait_cycles(2000);
    env.rc.run_stop();
    env.rc.wait_drained();
    foreach (env.fe[l]) env.fe[l].running = 0;

    // Every hit placed, every slice closed by watermark, no timeout anywhere
    env.check_run_complete();
    env.check_counters();
    env.check_watermark_closure(24'hFF_FFFF);
    env.rc.read_link_stats(ResendLink, stats);
    bw_report::check(stats.lock_losses == 1 && stats.timeouts == 0 && stats.stale == 0, $sformatf(
                     "link %0d: %0d lock losses, %0d timeouts, %0d stale",
                     ResendLink, stats.lock_losses, stats.timeouts, stats.stale));
    foreach (env.model.run.record_dead[k])
    bw_report::check(env.model.run.record_dead[k] == 0, $sformatf(
                     "slice %0d: dead links %06h", env.model.run.first_id + k,
                     env.model.run.record_dead[k]));
    env.check_no_loss();
    env.finish();
  end
endmodule
