// Commits armed around the cycle their target slice opens

`timescale 1ps / 1ps

module tb_top_commit_race;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    bit [31:0] newest;
    int unsigned epoch;
    int unsigned refused;
    int unsigned attempts;

    env = new("tb_top_commit_race", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 800_000;
    env.start();

    // Short slices, so that a commit write takes about as long as a slice
    set = tb_default_set();
    set.slice_ticks = 32;
    set.window = 2;
    env.set_traffic(24'hFF_FFFF, 12.0, 1.0, 12.0, 1.0);
    env.set_skew(4, 0);
    foreach (env.fe[l]) env.fe[l].frame_timeout = 6;
    env.start_run(set, 48'h0000_0B00_0000, 32'd0);
    env.wait_ticks(4 * 32);

    // Aim each commit at the next slice after a random delay, toggling the uplink count
    epoch = 0;
    for (attempts = 0; attempts < 40; attempts++) begin
      bit accepted;
      int unsigned reason;
      env.wait_cycles(tb_range(0, 480));
      env.rc.stage_uplinks(epoch % 2 == 0 ? 2 : 4);
      env.rc.read(RegNewestSlice, newest);
      env.rc.commit_at_slice(newest + 1, accepted, reason);
      if (accepted) begin
        epoch++;
        env.rc.wait_epoch(epoch);
      end else begin
        refused++;
        bw_report::check(reason == 6, $sformatf("commit refused with reason %0d", reason));
      end
    end
    $display("[%0d] %0d commits at the next slice: %0d applied, %0d refused as opened",
             env.clock.cycle, attempts, epoch, refused);
    bw_report::check(epoch > 0 && refused > 0, "the sweep did not reach both outcomes");
    env.wait_ticks(4 * 32);
    env.stop_and_check();
    env.finish();
  end
endmodule
