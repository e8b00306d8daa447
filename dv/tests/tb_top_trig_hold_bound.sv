// Pages of held triggered slices under HOLD stay within HIGH and the hold headroom

`timescale 1ps / 1ps

module tb_top_trig_hold_bound;
  import bw_tb_pkg::*;

  localparam tb_time_t Start = 48'h0000_0000_7000;
  localparam int unsigned SliceTicks = 256;
  localparam int unsigned Latency = 300;

  bw_tb_harness harness ();

  initial begin
    bw_trig_env env;
    tb_param_set_t set;
    bit [31:0] value;
    bit refused;

    env = new("tb_top_trig_hold_bound", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.progress_cycles = 50_000;

    // HOLD with HIGH well below the buffer, so the bound of the rules, HIGH
    // plus 24 links of headroom at 256-tick slices and the ready queue, lies
    // far under 8,192 pages. Every front end takes the whole 80 ticks to obey.
    env.setup_run(set, 2_000_000, SliceTicks, 4, 24'hFF_FFFF, 24'hFF_FFFF);
    set.uplinks = 4;
    set.mode = 1'b1;
    set.trigger_before = 16;
    set.trigger_after = 48;
    set.policy = 1'b0;
    set.low = 3000;
    set.high = 5000;
    env.set_skew(20, 1);
    foreach (env.fe[l]) begin
      env.fe[l].frame_timeout = 16;
      env.fe[l].hold_worst_case = 1;
    end
    env.set_trigger_latency(Latency, refused);
    env.timing.trigger_chance = 1.0 / 100.0;
    env.timing.delay_min = 20;
    env.timing.delay_max = 150;
    env.start_run(set, Start, 32'd900);
    env.wait_ticks(2 * SliceTicks);

    // Hold every uplink in XOFF, so events wait and the held slices keep
    // their pages until overload raises hold on every link
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 1;
    $display("[%0d] every uplink in XOFF", env.clock.cycle);
    env.wait_overload(32);

    // Let the hold take effect over several slices, sampling the pages
    for (int i = 0; i < 6; i++) begin
      env.wait_ticks(SliceTicks / 2);
      env.check_page_bound();
    end
    env.rc.read(RegHoldLinks, value);
    bw_report::check(value[23:0] == 24'hFF_FFFF, $sformatf(
                     "HOLD_LINKS %06h with every uplink in XOFF and held slices to drain", value));

    // Release the uplinks, then stop and check
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 0;
    $display("[%0d] XOFF released", env.clock.cycle);
    env.wait_ticks(16 * SliceTicks);
    env.timing.trigger_chance = 0.0;
    env.stop_and_check_events(8000);
    env.check_no_loss_events();
    env.check_truncation_count();
    env.rc.read(bw_adm_reg::SlicesTruncated, value);
    bw_report::check(value == 0, $sformatf("SLICES_TRUNCATED %0d under HOLD", value));
    env.finish();
  end
endmodule
