// Streaming restart with a lower first slice ID

`timescale 1ps / 1ps

module tb_top_restart_ids;
  import bw_tb_pkg::*;

  localparam bit [23:0] Links = 24'h00_00FF;
  localparam int unsigned Slices = 12;
  localparam bit [31:0] FirstId = 32'h8000_0000;
  localparam bit [31:0] SecondId = 32'h0000_0010;

  bw_tb_harness harness ();

  bw_env env;

  initial begin
    tb_param_set_t set;
    tb_link_stats_t baseline[24];
    int unsigned sent_before[24];
    int first_hit;
    int unsigned first_records;
    tb_time_t second_start;

    env = new("tb_top_restart_ids", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 600_000;
    env.scoreboard.debug_records = 40;
    env.start();

    // First run from the upper half of the ID space
    set = tb_default_set();
    set.slice_ticks = 64;
    set.window = 2;
    set.link_mask = Links;
    set.uplinks = 2;
    env.set_traffic(Links, 20.0, 1.0, 6.0, 1.0);
    env.set_skew(8, 1);
    env.start_run(set, 48'h0000_0000_4000, FirstId);
    env.wait_ticks(Slices * set.slice_ticks);
    env.stop_and_check();
    first_records = env.scoreboard.records;
    $display("[%0d] tb_top_restart_ids: first run ended at slice %08h after %0d records",
             env.clock.cycle, FirstId + env.model.run.newest, first_records);
    bw_report::check(env.model.run.newest >= int'(Slices) - 1, $sformatf(
                     "first run opened %0d slices, expected %0d", env.model.run.newest + 1, Slices));

    // Note the counters the first run left
    env.note_counters(baseline, sent_before, first_hit);

    // Second run from a low ID, on the same uplinks
    second_start = (env.clock.now + 48'h1000) & ~48'hFF;
    env.start_run(set, second_start, SecondId);
    env.wait_ticks(Slices * set.slice_ticks);
    env.quiesce_links();
    env.rc.run_stop();
    env.rc.wait_drained();
    env.check_run_complete();
    $display("[%0d] tb_top_restart_ids: second run ended at slice %08h after %0d records",
             env.clock.cycle, SecondId + env.model.run.newest,
             env.scoreboard.records - first_records);
    bw_report::check(env.scoreboard.records - first_records >= Slices, $sformatf(
                     "second run sent %0d records", env.scoreboard.records - first_records));
    env.check_counter_gain(baseline, sent_before, first_hit);
    env.finish();
  end
endmodule
