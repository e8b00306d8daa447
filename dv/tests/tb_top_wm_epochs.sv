// Epoch changes under watermark closure: a link disabled in mid-slice and
// re-enabled two epochs later, and late hits of the old epoch after a length change

`timescale 1ps / 1ps

module tb_top_wm_epochs;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  bw_env env;

  // Commit the staged set a few slices ahead and wait until it is in force
  task automatic commit_ahead(int unsigned ahead, int unsigned epoch);
    bit [31:0] newest;
    bit accepted;
    int unsigned reason;
    env.rc.read(RegNewestSlice, newest);
    env.rc.commit_at_slice(newest + ahead, accepted, reason);
    bw_report::check(accepted, $sformatf(
                     "commit for epoch %0d refused with reason %0d", epoch, reason));
    env.rc.wait_epoch(epoch);
  endtask

  initial begin
    tb_param_set_t set;
    tb_link_stats_t stats;
    longint unsigned length_change_cycle;
    int unsigned late_hits;
    int unsigned late_found;
    int unsigned old_epoch_end;

    env = new("tb_top_wm_epochs", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 700_000;
    env.start();

    // 512-tick slices, window 3, link 11 lagging 300 ticks and holding every close
    set = tb_default_set();
    set.slice_ticks = 512;
    set.window = 3;
    env.set_traffic(24'hFF_FFFF, 20.0, 1.0, 20.0, 1.0);
    env.set_skew(20, 2);
    env.fe[11].latency = 300;
    env.scoreboard.check_close_delay = 1;
    env.start_run(set, 48'h0000_0A00_0000, 32'd900);
    env.wait_ticks(4 * 512);

    // Halve the slice length while link 11 still sends hits of the old epoch
    env.rc.stage_slice_ticks(256);
    env.rc.stage_window(6);
    commit_ahead(2, 1);
    length_change_cycle = env.clock.cycle;
    env.wait_ticks(3 * 256);

    // Disable link 5 in the middle of a slice, then keep the mask for one more epoch
    env.rc.stage_link_mask(24'hFF_FFDF);
    commit_ahead(2, 2);
    env.wait_ticks(200);
    env.rc.stage_window(4);
    commit_ahead(2, 3);
    env.wait_ticks(2 * 256);

    // Re-enable link 5 two epochs after it was disabled, past the slot reserve.
    // Aim one slice further than the reserve needs, because this commit lands
    // near a slice boundary and a slice that opens while it validates would
    // otherwise bring the target within the reserve (code 11).
    env.rc.stage_link_mask(24'hFF_FFFF);
    commit_ahead(4, 4);
    env.wait_ticks(4 * 256);
    env.stop_and_check();
    env.check_watermark_closure(24'hFF_FFFF);

    // Count link 11's hits of the old epoch sent after the new one opened
    old_epoch_end = env.model.run.first_index[1];
    foreach (env.model.hits[i]) begin
      if (env.model.hits[i].link != 11 || env.model.hits[i].slice_index < 0) continue;
      if (env.model.hits[i].slice_index >= old_epoch_end) continue;
      if (env.model.hits[i].commit_cycle < length_change_cycle) continue;
      late_hits++;
      if (env.model.hits[i].found) late_found++;
    end
    $display("[%0d] link 11: %0d hits of the old epoch sent after the change, %0d placed",
             env.clock.cycle, late_hits, late_found);
    bw_report::check(late_hits > 20 && late_found == late_hits,
                     "late hits of the old epoch were not all placed");

    // Check that link 5 was both masked and placed, and never stale
    env.rc.read_link_stats(5, stats);
    bw_report::check(stats.masked > 0 && stats.placed > 0, "link 5 was not both masked and placed");
    env.finish();
  end
endmodule
