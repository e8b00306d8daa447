// Sixty-four pending triggers and a sixty-fifth

`timescale 1ps / 1ps

module tb_top_trig_overflow;
  import bw_tb_pkg::*;

  localparam tb_time_t Start = 48'h0000_0000_8000;

  bw_tb_harness harness ();

  initial begin
    bw_trig_env env;
    tb_param_set_t set;
    tb_time_t base;
    bit refused;
    bit [31:0] flags;

    env = new("tb_top_trig_overflow", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 600_000;
    env.start();

    set = tb_default_set();
    set.slice_ticks = 64;
    set.window = 4;
    set.link_mask = 24'h00_00FF;
    set.uplinks = 4;
    set.mode = 1'b1;
    set.trigger_before = 16;
    set.trigger_after = 48;
    env.set_traffic(24'h00_00FF, 20.0, 1.0, 10.0, 1.0);
    env.set_skew(10, 1);
    env.set_trigger_latency(300, refused);
    env.start_run(set, Start, 32'd0);
    env.wait_ticks(400);

    // Send 65 triggers back to back, whose windows end 40 ticks ahead
    base = env.clock.now - 8;
    for (int i = 0; i < 65; i++) env.timing.schedule(base + tb_time_t'(i / 16), env.clock.cycle);
    env.wait_triggers_sent();
    bw_report::check(env.events.overflowed == 1 && env.events.triggers[64].outcome ==
                     TRIG_OVERFLOWED, $sformatf(
                     "model: %0d of 65 triggers overflowed", env.events.overflowed));

    // A normal trigger afterwards
    env.wait_ticks(600);
    env.send_trigger(env.clock.now - 100);
    env.wait_ticks(400);
    env.stop_and_check_events();

    // Flag 5 on the first event only
    for (int e = 0; e < 65 && env.events.by_id.exists(e); e++) begin
      bw_record record;
      record = env.events.by_id[e].record;
      if (record == null) continue;
      flags = record.items[record.items.size()-TbTrailerItems];
      bw_report::check(flags[5] == (e == 0), $sformatf("event %0d: T0 %08h", e, flags));
    end
    env.finish();
  end
endmodule
