// Triggered-mode validation and the TRIGGER_LATENCY lock

`timescale 1ps / 1ps

module tb_top_trig_refusals;
  import bw_tb_pkg::*;

  localparam tb_time_t Start = 48'h0000_0000_6000;

  bw_tb_harness harness ();

  bw_trig_env env;

  // Start with a set and expect refusal with a code, or acceptance and a stop
  task automatic expect_start(string label, tb_param_set_t set, int unsigned latency,
                              int unsigned expected);
    bit accepted;
    int unsigned reason;
    bit refused;
    env.set_trigger_latency(latency, refused);
    bw_report::check(!refused, $sformatf("%s: TRIGGER_LATENCY refused with no run", label));
    env.rc.stage_set(set);
    env.rc.run_start(Start, 32'd0, accepted, reason);
    if (expected == 0) begin
      bw_report::check(accepted, $sformatf("%s: refused with reason %0d", label, reason));
      if (accepted) begin
        env.rc.run_stop();
        env.rc.wait_drained();
      end
    end else
      bw_report::check(!accepted && reason == expected, $sformatf(
                       "%s: accepted %0d reason %0d, expected refusal %0d",
                       label,
                       accepted,
                       reason,
                       expected
                       ));
  endtask

  // Write TRIGGER_LATENCY and check the outcome and the value kept
  task automatic expect_latency_write(string label, int unsigned value, bit expect_refused);
    bit refused;
    bit [31:0] kept;
    int unsigned before_value;
    before_value = env.events.trigger_latency;
    env.set_trigger_latency(value, refused);
    env.rc.read(RegTriggerLatency, kept);
    bw_report::check(refused == expect_refused && kept == (refused ? before_value : value),
                     $sformatf(
                     "%s: PSLVERR %0d, TRIGGER_LATENCY reads %0d", label, refused, kept));
  endtask

  initial begin
    tb_param_set_t set;
    tb_param_set_t wide;
    bit [31:0] newest;
    bit accepted;
    int unsigned reason;

    env = new("tb_top_trig_refusals", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 900_000;
    env.start();

    // One link, 64-tick slices, window 4, four uplinks, before 16, after 48
    set = tb_default_set();
    set.slice_ticks = 64;
    set.window = 4;
    set.link_mask = 24'h00_0001;
    set.mode = 1'b1;
    set.trigger_before = 16;
    set.trigger_after = 48;

    // Every case uses a latency of 1344 ticks, so that no write follows a triggered run
    set.window = 5;
    expect_start("33 slots", set, 1344, 5);
    set.window = 4;
    set.low = 156;
    expect_start("156 retained pages, LOW 156", set, 1344, 9);

    // SLOTS with 16-tick slices: 1 + 4 + 88 + 2
    set.slice_ticks = 16;
    set.window = 1;
    set.low = 4096;
    expect_start("16-tick slices", set, 1344, 5);

    // RETAINED_PAGES with 24 links: (4 + 7) x 408 + 16 against LOW 4096
    wide = tb_default_set();
    wide.slice_ticks = 256;
    wide.window = 4;
    wide.mode = 1'b1;
    wide.trigger_before = 16;
    wide.trigger_after = 48;
    expect_start("24 links of 256-tick slices", wide, 1344, 9);

    // Both limits met exactly: 4 + 4 + 24 = 32 slots, 156 pages against LOW 157
    set.slice_ticks = 64;
    set.window = 4;
    set.low = 157;
    expect_start("32 slots and 156 pages", set, 1344, 0);

    // Start a streaming run: TRIGGER_LATENCY may be written
    set = tb_default_set();
    set.slice_ticks = 64;
    set.window = 4;
    set.link_mask = 24'h00_000F;
    set.uplinks = 2;
    env.set_traffic(24'h00_000F, 20.0, 1.0, 10.0, 1.0);
    env.set_skew(10, 1);
    env.start_run(set, Start + 48'h1_0000, 32'd0);
    env.wait_ticks(200);
    expect_latency_write("streaming epoch", 1300, 0);

    // Arm a triggered set: the write is refused
    set.mode = 1'b1;
    set.trigger_before = 20;
    set.trigger_after = 40;
    env.rc.stage_set(set);
    env.rc.read(RegNewestSlice, newest);
    env.rc.commit_at_slice(newest + 8, accepted, reason);
    bw_report::check(accepted, $sformatf("triggered commit refused with reason %0d", reason));
    expect_latency_write("triggered set armed", 400, 1);

    // A triggered slice open: refused, and triggers make events
    env.rc.wait_epoch(1);
    env.wait_until(env.model.run.epoch_start[1] + 300);
    expect_latency_write("triggered slice open", 400, 1);
    env.send_trigger(env.clock.now - 100);
    env.send_trigger(env.clock.now - 20);

    // RETAINED_PAGES in a run: (4 + 7) x 408 + 16 pages against LOW 4096
    env.rc.stage_set(wide);
    env.rc.read(RegNewestSlice, newest);
    env.rc.commit_at_slice(newest + 8, accepted, reason);
    bw_report::check(!accepted && reason == 9, $sformatf(
                     "retained pages in a run: accepted %0d reason %0d", accepted, reason));

    // Back to streaming: refused until the kept slices are released
    set.mode = 1'b0;
    env.rc.stage_set(set);
    env.rc.read(RegNewestSlice, newest);
    env.rc.commit_at_slice(newest + 3, accepted, reason);
    bw_report::check(accepted, $sformatf("streaming commit refused with reason %0d", reason));
    env.rc.wait_epoch(2);
    expect_latency_write("triggered slices kept", 400, 1);
    env.wait_ticks(3000);
    expect_latency_write("kept slices released", 1344, 0);
    env.stop_and_check_events();
    env.finish();
  end
endmodule
