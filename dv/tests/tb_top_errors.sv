// Link errors and a front-end timestamp wrap inside an open slice

`timescale 1ps / 1ps

module tb_top_errors;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    tb_time_t start_time;
    int unsigned injected;
    bit [31:0] value;

    env = new("tb_top_errors", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 400_000;
    env.start();

    // Inject every kind of frame error on every link
    set = tb_default_set();
    set.slice_ticks = 128;
    env.set_traffic(24'hFF_FFFF, 20.0, 1.0, 30.0, 2.0);
    env.set_skew(400, 4);
    foreach (env.fe[l]) begin
      env.fe[l].error_chance = 0.12;
      env.fe[l].error_kinds = '{
          FE_ERR_CRC,
          FE_ERR_COUNT,
          FE_ERR_STRAY,
          FE_ERR_BAD_TYPE,
          FE_ERR_HEADER_IN_FRAME,
          FE_ERR_TIMESTAMP,
          FE_ERR_ORDER,
          FE_ERR_EXTRA_HIT
      };
    end

    // Enable the receiver error and drain interrupts
    env.rc.write(RegIrqEnable, 32'h24);

    // Start 448 ticks before the 24-bit timestamp wraps, in the middle of slice 3
    start_time = 48'h0123_45FF_FE40;
    env.start_run(set, start_time, 32'd77);
    env.wait_ticks(14 * 128);
    bw_report::check(env.clock.now[23:0] < start_time[23:0] && env.clock.now > start_time,
                     "local time did not pass the wrap");
    env.stop_and_check();

    // Check the interrupt causes, the pending bits and the pin
    env.rc.read(RegIrqStatus, value);
    bw_report::check(value == 32'h25, $sformatf("IRQ_STATUS %08h, expected 025", value));
    env.rc.read(RegIrqPending, value);
    bw_report::check(value == 32'h24, $sformatf("IRQ_PENDING %08h, expected 024", value));
    env.wait_cycles(20);
    bw_report::check(harness.apb.irq, "irq low with causes pending");
    env.rc.write(RegIrqStatus, 32'h24);
    env.rc.read(RegIrqStatus, value);
    bw_report::check(value == 32'h01, $sformatf("IRQ_STATUS %08h after clearing", value));
    env.wait_cycles(20);
    bw_report::check(!harness.apb.irq, "irq high after clearing");
    foreach (env.fe[l]) injected += env.fe[l].errors_injected;
    $display("[%0d] %0d frame errors injected", env.clock.cycle, injected);
    bw_report::check(injected > 100, "too few errors injected");
    env.finish();
  end
endmodule
