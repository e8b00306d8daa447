// Slice length commit while every link waits far beyond the window

`timescale 1ps / 1ps

module tb_top_hold_jump_commit;
  import bw_tb_pkg::*;

  localparam string Name = "tb_top_hold_jump_commit";
  localparam int unsigned SliceTicks = 64;
  localparam int unsigned NewSliceTicks = 128;
  localparam int unsigned Window = 4;
  localparam int unsigned JumpTicks = 4000;
  localparam int unsigned FirstAhead = 4;
  localparam int unsigned ValidationCycles = 100;
  localparam longint MinTicksBeyond = 8 * SliceTicks;
  localparam int unsigned RunTicks = 2000;
  localparam bit [31:0] FirstId = 32'd12000;
  localparam tb_time_t StartTime = 48'h0000_1800_0000;

  bw_tb_harness harness ();

  bw_env env;
  bw_adm_monitor adm;

  initial begin
    tb_param_set_t set;
    bit accepted;
    int unsigned reason;
    int unsigned ahead;
    int unsigned tries;
    bit [31:0] newest;
    bit [31:0] newest_after;
    bit [31:0] epoch;
    bit [31:0] target;
    int target_index;
    bit [31:0] newest_measured;
    longint unsigned measured_cycle;
    longint ticks_beyond;
    real rate;
    longint unsigned commit_cycle;
    int unsigned old_reads;
    int unsigned new_reads;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    adm.start_hold_run(400_000);

    // HOLD, 0.6 hits per tick on every link, 3 to 8 ticks behind
    set = adm.hold_set(SliceTicks, Window);
    adm.hold_traffic();
    env.start_run(set, StartTime, FirstId);
    adm.run_ticks(40 * SliceTicks, 200);

    // Stage the new slice length ahead of the jump
    set.slice_ticks = NewSliceTicks;
    env.rc.stage_set(set);

    // Move the detector's clock and local time on together, and let the links'
    // first items of the new time reach their receivers
    env.jump_time(JumpTicks);
    env.wait_ticks(6);

    // Measure how fast the window catches up, and aim the target a few slices
    // ahead of where the window will be once the commit has validated
    env.rc.read(RegNewestSlice, newest_measured);
    measured_cycle = env.clock.cycle;
    env.wait_cycles(60);
    env.rc.read(RegNewestSlice, newest);
    rate = real'(int'(newest - newest_measured)) / real'(env.clock.cycle - measured_cycle);
    ahead = int'(rate * ValidationCycles) + FirstAhead;
    tries = 0;
    do begin
      if (tries != 0) begin
        env.rc.read(RegNewestSlice, newest);
        ahead += 2 * FirstAhead;
      end
      target = newest + ahead;
      target_index = int'(target - FirstId);
      ticks_beyond = longint'(env.clock.now - 8) - longint'(env.model.slice_start(target_index));
      commit_cycle = env.clock.cycle;
      env.rc.commit_at_slice(target, accepted, reason);
      tries++;
    end while (!accepted && reason == 6 && tries < 4);
    bw_report::check(accepted, $sformatf("commit for slice %0d refused with reason %0d", target,
                                         reason));
    $display("[%0d] %s: window catching up %0.3f slices per cycle, commit for slice %0d written in cycle %0d with newest slice %0d and the links %0d ticks beyond the target's start",
             env.clock.cycle, Name, rate, target, commit_cycle, newest, ticks_beyond);

    // The catch-up must still cross the target after the arm
    bw_report::check(ticks_beyond >= MinTicksBeyond, $sformatf(
                     "links only %0d ticks beyond the start of target %0d at the commit",
                     ticks_beyond, target));

    // EPOCH shows the epoch of the newest opened slice
    while (new_reads < 20 && env.clock.cycle < commit_cycle + 60_000) begin
      bit [31:0] newest_first;
      env.rc.read(RegNewestSlice, newest_first);
      env.rc.read(RegEpoch, epoch);
      env.rc.read(RegNewestSlice, newest);
      if (tb_id_after(target, newest)) begin
        old_reads++;
        bw_report::check(epoch[15:0] == 0, $sformatf(
                         "EPOCH %08h with newest slice %0d before target %0d", epoch, newest,
                         target));
      end else if (!tb_id_after(target, newest_first)) begin
        new_reads++;
        bw_report::check(epoch[15:0] == 1, $sformatf(
                         "EPOCH %08h with newest slice %0d at or after target %0d", epoch,
                         newest_first, target));
      end
    end
    $display("[%0d] %s: %0d EPOCH reads before the target opened, %0d after", env.clock.cycle,
             Name, old_reads, new_reads);
    bw_report::check(new_reads == 20, "target slice never opened");

    // Let the window catch up and run on
    adm.run_ticks(RunTicks, 100);
    adm.check_caught_up(newest_after);

    // Stop, drain and account for every hit
    adm.drain_hold_run();
    adm.check_hold_run();

    // The last record belongs to the new epoch
    env.rc.read(RegEpoch, epoch);
    bw_report::check(epoch == 32'h0001_0001, $sformatf(
                     "EPOCH %08h after the drain, expected 00010001", epoch));
    env.finish();
  end
endmodule
