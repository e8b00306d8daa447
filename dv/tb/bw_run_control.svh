// Run-control model, an APB4 master with the shift crew's operations

// Register addresses
localparam bit [11:0] RegId = 12'h000;
localparam bit [11:0] RegVersion = 12'h004;
localparam bit [11:0] RegControl = 12'h008;
localparam bit [11:0] RegStatus = 12'h00C;
localparam bit [11:0] RegStartTimeLo = 12'h010;
localparam bit [11:0] RegStartTimeHi = 12'h014;
localparam bit [11:0] RegFirstSliceId = 12'h018;
localparam bit [11:0] RegLinkTimeout = 12'h01C;
localparam bit [11:0] RegTriggerLatency = 12'h020;
localparam bit [11:0] RegStageSliceTicks = 12'h040;
localparam bit [11:0] RegStageWindow = 12'h044;
localparam bit [11:0] RegStageLinkMask = 12'h048;
localparam bit [11:0] RegStageMode = 12'h04C;
localparam bit [11:0] RegStageTrigger = 12'h050;
localparam bit [11:0] RegStageUplinks = 12'h054;
localparam bit [11:0] RegStagePolicy = 12'h058;
localparam bit [11:0] RegStageHigh = 12'h05C;
localparam bit [11:0] RegStageLow = 12'h060;
localparam bit [11:0] RegCommit = 12'h070;
localparam bit [11:0] RegCommitStatus = 12'h074;
localparam bit [11:0] RegEpoch = 12'h078;
localparam bit [11:0] RegNewestSlice = 12'h07C;
localparam bit [11:0] RegPagesUsed = 12'h080;
localparam bit [11:0] RegPagesFree = 12'h084;
localparam bit [11:0] RegPagesLost = 12'h088;
localparam bit [11:0] RegPagesPeak = 12'h08C;
localparam bit [11:0] RegDeadLinks = 12'h090;
localparam bit [11:0] RegHoldLinks = 12'h094;
localparam bit [11:0] RegLinkSelect = 12'h100;
localparam bit [11:0] RegSnapPlaced = 12'h104;
localparam bit [11:0] RegHist = 12'h140;
localparam bit [11:0] RegHistClear = 12'h180;
localparam bit [11:0] RegWorstLatency = 12'h184;
localparam bit [11:0] RegIrqStatus = 12'h1A0;
localparam bit [11:0] RegIrqEnable = 12'h1A4;
localparam bit [11:0] RegIrqPending = 12'h1A8;
localparam bit [11:0] RegOverloadEntries = 12'h1C0;
localparam bit [11:0] RegHoldCycles = 12'h1C4;
localparam bit [11:0] RegSlicesTruncated = 12'h1C8;
localparam bit [11:0] RegForcedCloses = 12'h1CC;
localparam bit [11:0] RegTrigAccepted = 12'h1D0;
localparam bit [11:0] RegTrigLate = 12'h1D4;
localparam bit [11:0] RegTrigOverflowed = 12'h1D8;
localparam bit [11:0] RegTrigIgnored = 12'h1DC;

// Interrupt cause of a link timeout
localparam int unsigned IrqLinkTimeout = 8;

// COMMIT_STATUS reason codes
localparam int unsigned ReasonNone = 0;
localparam int unsigned ReasonTargetOpened = 6;
localparam int unsigned ReasonArmed = 7;
localparam int unsigned ReasonNotRunning = 8;
localparam int unsigned ReasonTargetNear = 11;

function automatic string tb_reason_name(int unsigned reason);
  case (reason)
    0: return "none";
    1: return "RANGE";
    2: return "WINDOW_PAGES";
    3: return "LOW_HIGH";
    4: return "HEADROOM";
    5: return "SLOTS";
    6: return "TARGET_OPENED";
    7: return "ARMED";
    8: return "NOT_RUNNING";
    9: return "RETAINED_PAGES";
    11: return "TARGET_NEAR";
    default: return "unknown";
  endcase
endfunction

// Time shared by the models: core cycles and local ticks
class bw_clock_state;
  longint unsigned cycle;
  tb_time_t now;
  int unsigned phase;
  bit core_in_reset;
  int unsigned guard;

  function void rebase(tb_time_t value);
    now   = value;
    phase = 0;
  endfunction
endclass

class bw_run_control;
  virtual bw_apb_if vif;
  bw_clock_state clock;
  bw_ref_model model;
  tb_param_set_t staged;
  int unsigned timeout_cycles = 4000;
  bit verbose = 1;
  longint unsigned setup_cycle;
  longint unsigned done_cycle;

  function new(virtual bw_apb_if vif, bw_clock_state clock, bw_ref_model model);
    this.vif = vif;
    this.clock = clock;
    this.model = model;
    staged = tb_default_set();
  endfunction

  // One APB4 transfer, starting at the next pclk edge
  task access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
               output bit [31:0] rdata, output bit error);
    int unsigned waited;
    @(posedge vif.pclk);
    setup_cycle = clock.cycle;
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= write ? wdata : 32'($urandom);
    vif.pstrb <= write ? strb : 4'h0;
    vif.pprot <= 3'($urandom);
    @(posedge vif.pclk);
    vif.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge vif.pclk);
      waited++;
    end while (!vif.pready && waited < timeout_cycles);
    rdata = vif.prdata;
    error = vif.pslverr;
    done_cycle = clock.cycle;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    if (!vif.pready) begin
      bw_report::error($sformatf(
                       "APB %s of %03h got no PREADY in %0d cycles",
                       write ? "write" : "read",
                       addr,
                       timeout_cycles
                       ));
      error = 1;
    end
  endtask

  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    bit error;
    access (1'b1, addr, data, strb, unused, error);
    bw_report::check(!error, $sformatf("APB write of %03h got PSLVERR", addr));
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    bit error;
    access (1'b0, addr, 32'h0, 4'h0, data, error);
    bw_report::check(!error, $sformatf("APB read of %03h got PSLVERR", addr));
  endtask

  // Cycles without a PHY word before a link counts as dead
  task set_link_timeout(int unsigned cycles);
    write(RegLinkTimeout, cycles);
    model.link_timeout = cycles;
    if (verbose) $display("[%0d] link timeout %0d cycles", clock.cycle, cycles);
  endtask

  // Staged parameters
  task stage_slice_ticks(int unsigned ticks);
    write(RegStageSliceTicks, ticks);
    staged.slice_ticks = ticks;
  endtask

  task stage_window(int unsigned depth);
    write(RegStageWindow, depth);
    staged.window = depth;
  endtask

  task stage_link_mask(bit [23:0] mask);
    write(RegStageLinkMask, {8'h0, mask});
    staged.link_mask = mask;
  endtask

  task stage_mode(bit mode, int unsigned before_ticks = 0, int unsigned after_ticks = 0);
    write(RegStageMode, {31'h0, mode});
    write(RegStageTrigger, {6'h0, 10'(after_ticks), 6'h0, 10'(before_ticks)});
    staged.mode = mode;
    staged.trigger_before = before_ticks;
    staged.trigger_after = after_ticks;
  endtask

  task stage_uplinks(int unsigned uplinks);
    write(RegStageUplinks, uplinks);
    staged.uplinks = uplinks;
  endtask

  task stage_policy(bit policy);
    write(RegStagePolicy, {31'h0, policy});
    staged.policy = policy;
  endtask

  task stage_thresholds(int unsigned high, int unsigned low);
    write(RegStageHigh, high);
    write(RegStageLow, low);
    staged.high = high;
    staged.low  = low;
  endtask

  task stage_set(tb_param_set_t set);
    stage_slice_ticks(set.slice_ticks);
    stage_window(set.window);
    stage_link_mask(set.link_mask);
    stage_mode(set.mode, set.trigger_before, set.trigger_after);
    stage_uplinks(set.uplinks);
    stage_policy(set.policy);
    stage_thresholds(set.high, set.low);
  endtask

  // Wait for the outcome of a START or COMMIT
  task wait_commit_done(output bit accepted, output int unsigned reason, output int unsigned epoch);
    bit [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      read(RegCommitStatus, status);
      polls++;
    end while (!status[1] && polls < 200);
    bw_report::check(status[1], "COMMIT_STATUS never showed done");
    accepted = status[2];
    reason = status[7:4];
    epoch = status[31:16];
  endtask

  task commit_at_slice(bit [31:0] target, output bit accepted, output int unsigned reason);
    tb_param_set_t snapshot;
    int unsigned   epoch;
    snapshot = staged;
    model.commit_written(snapshot, target);
    write(RegCommit, target);
    wait_commit_done(accepted, reason, epoch);
    if (verbose)
      $display(
          "[%0d] commit for slice %0d: %s, reason %0d (%s), epoch %0d",
          clock.cycle,
          target,
          accepted ? "accepted" : "refused",
          reason,
          tb_reason_name(
              reason
          ),
          epoch
      );
    if (accepted) model.commit_accepted(target, snapshot);
    model.commit_settled();
  endtask

  // With keep_clock the detector clock runs on, for a START_TIME set behind it
  task run_start(tb_time_t start_time, bit [31:0] first_id, output bit accepted,
                 output int unsigned reason, input bit [31:0] control = 32'h1,
                 input bit keep_clock = 0);
    longint unsigned start_cycle;
    write_start_registers(start_time, first_id);
    start_cycle = clock.cycle;
    write(RegControl, control);
    run_start_settle(start_time, first_id, start_cycle, accepted, reason, keep_clock);
  endtask

  task write_start_registers(tb_time_t start_time, bit [31:0] first_id);
    write(RegStartTimeLo, start_time[31:0]);
    write(RegStartTimeHi, {16'h0, start_time[47:32]});
    write(RegFirstSliceId, first_id);
  endtask

  // Read the outcome of a START written in start_cycle and start the model's run
  task run_start_settle(tb_time_t start_time, bit [31:0] first_id, longint unsigned start_cycle,
                        output bit accepted, output int unsigned reason,
                        input bit keep_clock = 0);
    int unsigned epoch;
    wait_commit_done(accepted, reason, epoch);
    if (verbose)
      $display(
          "[%0d] run start at %0h, first slice %0d: %s, reason %0d",
          clock.cycle,
          start_time,
          first_id,
          accepted ? "accepted" : "refused",
          reason
      );
    if (accepted) begin
      bw_report::check(epoch == 0, $sformatf("run started with epoch %0d", epoch));
      if (!keep_clock) clock.rebase(start_time + (clock.cycle - start_cycle) / 15);
      model.run_started(start_time, first_id, staged, start_cycle);
    end
  endtask

  task run_stop();
    model.stop_written();
    write(RegControl, 32'h2);
    model.run_stopped(clock.cycle);
    model.stop_settled();
    if (verbose) $display("[%0d] run stop", clock.cycle);
  endtask

  task wait_drained(int unsigned max_polls = 2000);
    bit [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      read(RegStatus, status);
      polls++;
    end while (!status[1] && polls < max_polls);
    bw_report::check(status[1], "STATUS never showed drained");
    if (status[1]) model.run_drained(clock.cycle);
    if (verbose) $display("[%0d] run drained after %0d polls", clock.cycle, polls);
  endtask

  task wait_epoch(int unsigned epoch, int unsigned max_polls = 5000);
    bit [31:0] value;
    int unsigned polls;
    polls = 0;
    do begin
      read(RegEpoch, value);
      polls++;
    end while (value[15:0] < epoch && polls < max_polls);
    bw_report::check(value[15:0] >= epoch, $sformatf("epoch %0d never opened", epoch));
  endtask

  task read_link_stats(int unsigned link, output tb_link_stats_t stats);
    bit [31:0] value[14];
    write(RegLinkSelect, link);
    for (int i = 0; i < 14; i++) read(RegSnapPlaced + 12'(4 * i), value[i]);
    stats.placed = value[0];
    stats.stale = value[1];
    stats.masked = value[2];
    stats.truncated = value[3];
    stats.prerun = value[4];
    stats.timeouts = value[5];
    stats.frames = value[6];
    stats.hits = value[7];
    stats.crc_errors = value[8];
    stats.framing_errors = value[9];
    stats.lock_losses = value[10];
    stats.timestamp_errors = value[11];
    stats.overflows = value[12];
    stats.locked = value[13][0];
  endtask
endclass
