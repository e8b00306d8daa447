// WORST_LATENCY after a stop under light load

`timescale 1ps / 1ps

module tb_top_stop_latency;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    bit [31:0] worst_register;

    env = new("tb_top_stop_latency", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 600_000;
    env.start();

    // Light traffic, default set
    set = tb_default_set();
    env.set_traffic(24'hFF_FFFF, 5.0, 1.0, 20.0, 1.0);
    env.set_skew(20, 1);
    env.start_run(set, 48'h0000_0100_0000, 32'd0);
    env.rc.write(RegWorstLatency, 32'h0);
    env.wait_ticks(200);
    env.stop_and_check();

    // Compare the register with the largest latency the uplink model measured
    env.rc.read(RegWorstLatency, worst_register);
    $display("WORST_LATENCY register %0d (0x%08h), largest measured %0d ticks", worst_register,
             worst_register, env.scoreboard.worst_latency);
    // The register counts from the slice's end and the model from its final tick, one tick
    // earlier. The testbench's tick count runs up to one tick ahead of the block's local time,
    // because it is anchored before the START write completes, so the model reads one or two
    // ticks more.
    bw_report::check(longint'(worst_register) + 1 == env.scoreboard.worst_latency ||
                     longint'(worst_register) + 2 == env.scoreboard.worst_latency,
                     "WORST_LATENCY is not the largest latency");
    env.finish();
  end
endmodule
