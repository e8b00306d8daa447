// APB reset alone in mid-traffic

`timescale 1ps / 1ps

module tb_top_apb_reset;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    bit [31:0] value;
    bit error;

    env = new("tb_top_apb_reset", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 400_000;
    env.start();

    // Stream on every link and let the run start raise an interrupt
    set = tb_default_set();
    set.slice_ticks = 128;
    set.window = 4;
    env.rc.write(RegIrqEnable, 32'h1);
    env.set_traffic(24'hFF_FFFF, 30.0, 1.0, 30.0, 1.0);
    env.set_skew(200, 4);
    env.start_run(set, 48'h0000_0300_0000, 32'd10);
    env.wait_ticks(6 * 128);
    bw_report::check(harness.apb.irq, "irq not raised by the accepted run start");

    // Cut a staged write off with the APB reset, then hold the reset with a
    // TRIGGER presented in every pclk cycle of it
    @(posedge harness.pclk);
    harness.apb.psel <= 1'b1;
    harness.apb.penable <= 1'b0;
    harness.apb.pwrite <= 1'b1;
    harness.apb.paddr <= RegStageHigh;
    harness.apb.pwdata <= 32'd5000;
    harness.apb.pstrb <= 4'hF;
    @(posedge harness.pclk);
    harness.apb.penable <= 1'b1;
    harness.apb.presetn <= 1'b0;
    @(posedge harness.pclk);
    harness.apb.psel <= 1'b0;
    harness.apb.penable <= 1'b0;
    $display("[%0d] APB reset asserted", env.clock.cycle);
    repeat (12) begin
      @(posedge harness.pclk);
      bw_report::check(!harness.apb.irq, "irq high during APB reset");
      env.queue_streaming_trigger();
    end

    // Access and TRIGGER in the first cycle after the reset ends
    harness.apb.presetn <= 1'b1;
    env.queue_streaming_trigger();
    env.rc.access(1'b0, RegId, 32'h0, 4'h0, value, error);
    bw_report::check(!error && value == 32'h4257_5453, $sformatf(
                     "first read after APB reset: PSLVERR %0d, ID %08h", error, value));
    $display("[%0d] APB reset released and first access served", env.clock.cycle);

    // The cut-off write took effect once or not at all, and the core carried on
    env.rc.read(RegStageHigh, value);
    bw_report::check(value == 6144 || value == 5000, $sformatf(
                     "STAGE_HIGH %0d after a write cut off by APB reset", value));
    env.rc.write(RegStageHigh, 32'd6144);
    env.rc.read(RegStatus, value);
    bw_report::check(value[0] == 1, "run stopped by an APB reset");
    env.wait_cycles(20);
    bw_report::check(harness.apb.irq, "irq did not return after APB reset");

    // Finish the run and account for every hit across the APB reset
    env.wait_ticks(6 * 128);
    env.stop_and_check();
    env.check_triggers_ignored();
    env.finish();
  end
endmodule
