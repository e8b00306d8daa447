// Register map: reset values, unmapped addresses, access types and strobes

`timescale 1ps / 1ps

module tb_top_registers;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  bw_env env;

  task automatic expect_read(bit [11:0] addr, bit [31:0] expected, string label);
    bit [31:0] value;
    env.rc.read(addr, value);
    bw_report::check(value == expected, $sformatf(
                     "%s (%03h) reads %08h, expected %08h", label, addr, value, expected));
  endtask

  initial begin
    bit [31:0] value;
    bit error;
    bit [11:0] unmapped[$];

    env = new("tb_top_registers", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 200_000;
    env.start();

    // Check reset values
    expect_read(RegId, 32'h4257_5453, "ID");
    expect_read(RegVersion, 32'h0001_0000, "VERSION");
    expect_read(RegControl, 32'h0, "CONTROL");
    expect_read(RegStatus, 32'h0, "STATUS");
    expect_read(RegStartTimeLo, 32'h0, "START_TIME_LO");
    expect_read(RegStartTimeHi, 32'h0, "START_TIME_HI");
    expect_read(RegFirstSliceId, 32'h0, "FIRST_SLICE_ID");
    expect_read(RegLinkTimeout, 32'd120000, "LINK_TIMEOUT");
    expect_read(RegTriggerLatency, 32'd2000, "TRIGGER_LATENCY");
    expect_read(RegStageSliceTicks, 32'd256, "STAGE_SLICE_TICKS");
    expect_read(RegStageWindow, 32'd8, "STAGE_WINDOW");
    expect_read(RegStageLinkMask, 32'h00FF_FFFF, "STAGE_LINK_MASK");
    expect_read(RegStageMode, 32'h0, "STAGE_MODE");
    expect_read(RegStageTrigger, 32'h0, "STAGE_TRIGGER");
    expect_read(RegStageUplinks, 32'd4, "STAGE_UPLINKS");
    expect_read(RegStagePolicy, 32'h0, "STAGE_POLICY");
    expect_read(RegStageHigh, 32'd6144, "STAGE_HIGH");
    expect_read(RegStageLow, 32'd4096, "STAGE_LOW");
    expect_read(RegCommit, 32'h0, "COMMIT");
    expect_read(RegCommitStatus, 32'h0, "COMMIT_STATUS");
    expect_read(RegEpoch, 32'h0, "EPOCH");
    expect_read(RegNewestSlice, 32'h0, "NEWEST_SLICE");
    expect_read(RegPagesLost, 32'h0, "PAGES_LOST");
    env.check_pages_idle();
    expect_read(RegLinkSelect, 32'h0, "LINK_SELECT");
    for (int i = 0; i < 14; i++) expect_read(RegSnapPlaced + 12'(4 * i), 32'h0, "SNAP");
    expect_read(RegHistClear, 32'h0, "HIST_CLEAR");
    expect_read(RegWorstLatency, 32'h0, "WORST_LATENCY");
    expect_read(12'h188, 32'h0, "ECC_CORRECTED");
    expect_read(12'h18C, 32'h0, "ECC_UNCORRECTABLE");
    expect_read(12'h190, 32'h0, "ECC_LAST_PAGE");
    expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS");
    expect_read(RegIrqEnable, 32'h0, "IRQ_ENABLE");
    expect_read(RegIrqPending, 32'h0, "IRQ_PENDING");

    // Check that unmapped addresses answer PSLVERR, and writes to them do nothing
    unmapped = '{
        12'h024,
        12'h03C,
        12'h064,
        12'h06C,
        12'h098,
        12'h0FC,
        12'h13C,
        12'h194,
        12'h19C,
        12'h1AC,
        12'h800,
        12'hFFC
    };
    foreach (unmapped[i]) begin
      env.rc.access(1'b1, unmapped[i], 32'hFFFF_FFFF, 4'hF, value, error);
      bw_report::check(error, $sformatf("write to unmapped %03h got no PSLVERR", unmapped[i]));
      env.rc.access(1'b0, unmapped[i], 32'h0, 4'h0, value, error);
      bw_report::check(error, $sformatf("read of unmapped %03h got no PSLVERR", unmapped[i]));
    end
    expect_read(RegStageWindow, 32'd8, "STAGE_WINDOW after unmapped writes");
    expect_read(RegStatus, 32'h0, "STATUS after unmapped writes");

    // Check that writes to read-only registers are ignored without error
    env.rc.write(RegId, 32'h1234_5678);
    env.rc.write(RegPagesFree, 32'h0);
    env.rc.write(RegSnapPlaced, 32'hFFFF_FFFF);
    expect_read(RegId, 32'h4257_5453, "ID after a write");
    env.check_pages_idle();
    expect_read(RegSnapPlaced, 32'h0, "SNAP_PLACED after a write");

    // Check byte strobes on read-write registers
    env.rc.write(RegStageLinkMask, 32'h00A5_5A3C, 4'b0001);
    expect_read(RegStageLinkMask, 32'h00FF_FF3C, "STAGE_LINK_MASK after a byte-0 write");
    env.rc.write(RegStageLinkMask, 32'h0012_3400, 4'b0110);
    expect_read(RegStageLinkMask, 32'h0012_343C, "STAGE_LINK_MASK after a byte-1,2 write");
    env.rc.write(RegFirstSliceId, 32'hDEAD_BEEF, 4'b1000);
    expect_read(RegFirstSliceId, 32'hDE00_0000, "FIRST_SLICE_ID after a byte-3 write");
    env.rc.write(RegStartTimeLo, 32'h8765_4321);
    env.rc.write(RegStartTimeHi, 32'h0000_ABCD);
    expect_read(RegStartTimeLo, 32'h8765_4321, "START_TIME_LO");
    expect_read(RegStartTimeHi, 32'h0000_ABCD, "START_TIME_HI");
    env.rc.write(RegIrqEnable, 32'h0000_01FF);
    expect_read(RegIrqEnable, 32'h0000_01FF, "IRQ_ENABLE");

    // Check that an action register acts on a write with only one strobe set
    env.rc.write(RegStageLinkMask, 32'h00FF_FFFF);
    env.rc.write(RegFirstSliceId, 32'd0);
    env.rc.write(RegStartTimeHi, 32'd0);
    env.rc.write(RegStartTimeLo, 32'h0000_6000);
    env.rc.write(RegControl, 32'h1, 4'b0001);
    env.model.run_started(48'h0000_0000_6000, 32'd0, tb_default_set(), env.clock.cycle);
    env.wait_cycles(400);
    env.rc.read(RegStatus, value);
    bw_report::check(value[0], $sformatf("START with one strobe did not start: STATUS %08h", value
                     ));
    env.rc.read(RegIrqPending, value);
    bw_report::check(value == 32'h1, $sformatf("IRQ_PENDING %08h after START", value));
    env.rc.write(RegControl, 32'h2, 4'b0001);
    env.model.run_stopped(env.clock.cycle);
    env.rc.wait_drained();
    env.check_run_complete();
    env.rc.read(RegIrqStatus, value);
    bw_report::check(value == 32'h5, $sformatf("IRQ_STATUS %08h after drain", value));
    env.rc.write(RegIrqStatus, 32'h4);
    expect_read(RegIrqStatus, 32'h1, "IRQ_STATUS after clearing cause 2");
    env.finish();
  end
endmodule
