// Triggered slices cut short when the buffer runs out of pages

`timescale 1ps / 1ps

module tb_top_trig_page_cut;
  import bw_tb_pkg::*;

  localparam tb_time_t Start = 48'h0000_0000_6000;
  localparam int unsigned SliceTicks = 256;
  localparam int unsigned Latency = 300;
  localparam int unsigned CutTriggers = 10;

  bw_tb_harness harness ();

  initial begin
    bw_trig_env env;
    tb_param_set_t set;
    bit [31:0] free;
    bit [31:0] truncated;
    bit refused;
    int unsigned polls;
    tb_time_t cut_time;

    env = new("tb_top_trig_page_cut", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.progress_cycles = 50_000;

    // A deep window under TRUNCATE with HIGH at the headroom limit of check 4,
    // so the slices open when overload is set can take more pages than are left
    env.setup_run(set, 2_000_000, SliceTicks, 16, 24'hFF_FFFF, 24'hFF_FFFF);
    set.uplinks = 4;
    set.mode = 1'b1;
    set.trigger_before = 16;
    set.trigger_after = 48;
    set.policy = 1'b1;
    set.low = 7780;
    set.high = 8192 - 16 - 24 * (14 + 1);
    env.set_skew(20, 1);
    foreach (env.fe[l]) env.fe[l].frame_timeout = 16;
    env.set_trigger_latency(Latency, refused);
    env.start_run(set, Start, 32'd40);
    env.wait_ticks(2 * SliceTicks);
    env.send_trigger(env.clock.now - 100);
    env.wait_ticks(SliceTicks);

    // Hold every uplink in XOFF with one trigger pending, so its event keeps
    // every later slice and the buffer fills
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 1;
    $display("[%0d] every uplink in XOFF", env.clock.cycle);
    env.send_trigger(env.clock.now - 50);
    polls = 0;
    do begin
      env.wait_ticks(16);
      env.rc.read(RegPagesFree, free);
      polls++;
    end while (free != 0 && polls < 2000);
    bw_report::check(free == 0, "the buffer never ran out of pages with every uplink in XOFF");
    cut_time = env.clock.now;
    $display("[%0d] no page free at tick %0h", env.clock.cycle, cut_time);
    env.check_page_bound();

    // Place triggers across the ticks the links were sending when the pages ran out
    for (int i = 0; i < CutTriggers; i++)
      env.timing.schedule(cut_time - 240 + tb_time_t'(40 * i), env.clock.cycle);
    env.wait_triggers_sent();
    env.wait_ticks(3 * SliceTicks);
    env.check_page_bound();

    // Let the events leave and the pages return, then stop and check
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 0;
    $display("[%0d] XOFF released", env.clock.cycle);
    env.wait_ticks(16 * SliceTicks);
    env.stop_and_check_events(8000);
    env.check_no_loss_events();
    env.check_truncation_count();
    env.rc.read(bw_adm_reg::SlicesTruncated, truncated);
    bw_report::check(env.events.cut_seen.size() != 0, $sformatf(
                     "no event showed hits of a slice cut for want of a page (%0d slices truncated)",
                     truncated));
    $display("[%0d] %0d slices shown cut for want of a page", env.clock.cycle,
             env.events.cut_seen.size());
    env.finish();
  end
endmodule
