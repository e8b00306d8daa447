// XOFF on each of four uplinks in the middle of a record

`timescale 1ps / 1ps

module tb_top_xoff_mid_record;
  import bw_tb_pkg::*;

  localparam int unsigned Rounds = 4;
  localparam longint unsigned WaitLimit = 60_000;

  bw_tb_harness harness ();

  bw_env env;
  int unsigned hits[4];

  // Wait for a beat of uplink u taken in mid-record, then hold XOFF there
  task automatic xoff_in_record(int unsigned u, int unsigned cycles);
    longint unsigned waited;
    waited = 0;
    while (!(harness.up.tvalid[u] && harness.up.tready[u] && !harness.up.tlast[u]) &&
           waited < WaitLimit) begin
      @(posedge harness.clk);
      waited++;
    end
    if (waited == WaitLimit) return;
    env.serializer[u].force_xoff = 1;
    hits[u]++;
    env.wait_cycles(cycles);
    env.serializer[u].force_xoff = 0;
  endtask

  initial begin
    tb_param_set_t set;

    env = new("tb_top_xoff_mid_record", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 900_000;
    env.start();

    // Four uplinks with throttled tready, 64-tick slices on every link
    foreach (env.serializer[u]) env.serializer[u].stall_chance = 0.3;
    set = tb_default_set();
    set.slice_ticks = 64;
    set.window = 4;
    env.set_traffic(24'hFF_FFFF, 40.0, 1.0, 10.0, 1.0);
    env.set_skew(100, 4);
    env.start_run(set, 48'h0000_0000_9000, 32'd77);
    env.wait_ticks(6 * 64);

    // Hold XOFF on every uplink in turn while it carries a record
    for (int round = 0; round < Rounds; round++) begin
      fork
        xoff_in_record(0, 300 + 100 * round);
        xoff_in_record(1, 200 + 150 * round);
        xoff_in_record(2, 400);
        xoff_in_record(3, 100 + 250 * round);
      join
      env.wait_ticks(64);
    end
    foreach (hits[u]) begin
      $display("[%0d] uplink %0d: XOFF raised %0d times in mid-record", env.clock.cycle, u,
               hits[u]);
      bw_report::check(hits[u] != 0, $sformatf("uplink %0d never carried a record to pause", u));
    end

    env.stop_and_check();
    env.finish();
  end
endmodule
