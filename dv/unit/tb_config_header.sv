// Register header consistency test

module tb_config_header;
  import bw_pkg::*;
  import bw_reg_pkg::*;

  int unsigned expected[string];
  bit seen[string];
  int errors = 0;
  int checks = 0;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  // Locate the header from this file, which sits two folders below the root
  function automatic string header_path();
    string path = `__FILE__;
    int slash = -1;
    for (int index = 0; index < path.len(); index++) begin
      if (path[index] == "/") begin
        slash = index;
      end
    end
    path = (slash < 0) ? "." : path.substr(0, slash - 1);
    return {path, "/../../include/bw_tsb_regs.h"};
  endfunction

  // Read a C literal in decimal or hexadecimal, with an unsigned suffix
  function automatic bit parse_value(input string text, output int unsigned value);
    string digits = text;
    if (digits.len() > 0 && (digits[digits.len()-1] == "u" || digits[digits.len()-1] == "U")) begin
      digits = digits.substr(0, digits.len() - 2);
    end
    if (digits.len() > 2 && digits[0] == "0" && (digits[1] == "x" || digits[1] == "X")) begin
      digits = digits.substr(2, digits.len() - 1);
      return $sscanf(digits, "%h", value) == 1;
    end
    return $sscanf(digits, "%d", value) == 1;
  endfunction

  initial begin
    string path;
    string line;
    string keyword;
    string name;
    string text;
    int unsigned value;
    int file;
    int defines;
    string test_name;

    // Package values under their header names
    expected["BW_TSB_ID"] = 32'(AddrId);
    expected["BW_TSB_VERSION"] = 32'(AddrVersion);
    expected["BW_TSB_CONTROL"] = 32'(AddrControl);
    expected["BW_TSB_STATUS"] = 32'(AddrStatus);
    expected["BW_TSB_START_TIME_LO"] = 32'(AddrStartTimeLo);
    expected["BW_TSB_START_TIME_HI"] = 32'(AddrStartTimeHi);
    expected["BW_TSB_FIRST_SLICE_ID"] = 32'(AddrFirstSliceId);
    expected["BW_TSB_LINK_TIMEOUT"] = 32'(AddrLinkTimeout);
    expected["BW_TSB_TRIGGER_LATENCY"] = 32'(AddrTriggerLatency);
    expected["BW_TSB_STAGE_SLICE_TICKS"] = 32'(AddrStageSliceTicks);
    expected["BW_TSB_STAGE_WINDOW"] = 32'(AddrStageWindow);
    expected["BW_TSB_STAGE_LINK_MASK"] = 32'(AddrStageLinkMask);
    expected["BW_TSB_STAGE_MODE"] = 32'(AddrStageMode);
    expected["BW_TSB_STAGE_TRIGGER"] = 32'(AddrStageTrigger);
    expected["BW_TSB_STAGE_UPLINKS"] = 32'(AddrStageUplinks);
    expected["BW_TSB_STAGE_POLICY"] = 32'(AddrStagePolicy);
    expected["BW_TSB_STAGE_HIGH"] = 32'(AddrStageHigh);
    expected["BW_TSB_STAGE_LOW"] = 32'(AddrStageLow);
    expected["BW_TSB_COMMIT"] = 32'(AddrCommit);
    expected["BW_TSB_COMMIT_STATUS"] = 32'(AddrCommitStatus);
    expected["BW_TSB_EPOCH"] = 32'(AddrEpoch);
    expected["BW_TSB_NEWEST_SLICE"] = 32'(AddrNewestSlice);
    expected["BW_TSB_PAGES_USED"] = 32'(AddrPagesUsed);
    expected["BW_TSB_PAGES_FREE"] = 32'(AddrPagesFree);
    expected["BW_TSB_PAGES_LOST"] = 32'(AddrPagesLost);
    expected["BW_TSB_PAGES_PEAK"] = 32'(AddrPagesPeak);
    expected["BW_TSB_DEAD_LINKS"] = 32'(AddrDeadLinks);
    expected["BW_TSB_HOLD_LINKS"] = 32'(AddrHoldLinks);
    expected["BW_TSB_LINK_SELECT"] = 32'(AddrLinkSelect);
    expected["BW_TSB_SNAP_PLACED"] = 32'(AddrSnapPlaced);
    expected["BW_TSB_SNAP_STALE"] = 32'(AddrSnapStale);
    expected["BW_TSB_SNAP_MASKED"] = 32'(AddrSnapMasked);
    expected["BW_TSB_SNAP_TRUNCATED"] = 32'(AddrSnapTruncated);
    expected["BW_TSB_SNAP_PRERUN"] = 32'(AddrSnapPrerun);
    expected["BW_TSB_SNAP_TIMEOUTS"] = 32'(AddrSnapTimeouts);
    expected["BW_TSB_SNAP_FRAMES"] = 32'(AddrSnapFrames);
    expected["BW_TSB_SNAP_HITS"] = 32'(AddrSnapHits);
    expected["BW_TSB_SNAP_CRC_ERRORS"] = 32'(AddrSnapCrcErrors);
    expected["BW_TSB_SNAP_FRAMING_ERRORS"] = 32'(AddrSnapFramingErrors);
    expected["BW_TSB_SNAP_LOCK_LOSSES"] = 32'(AddrSnapLockLosses);
    expected["BW_TSB_SNAP_TIMESTAMP_ERRORS"] = 32'(AddrSnapTimestampErrors);
    expected["BW_TSB_SNAP_OVERFLOWS"] = 32'(AddrSnapOverflows);
    expected["BW_TSB_SNAP_STATUS"] = 32'(AddrSnapStatus);
    expected["BW_TSB_HIST_BASE"] = 32'(AddrHist);
    expected["BW_TSB_HIST_BINS"] = 32'(HistBins);
    expected["BW_TSB_HIST_CLEAR"] = 32'(AddrHistClear);
    expected["BW_TSB_WORST_LATENCY"] = 32'(AddrWorstLatency);
    expected["BW_TSB_ECC_CORRECTED"] = 32'(AddrEccCorrected);
    expected["BW_TSB_ECC_UNCORRECTABLE"] = 32'(AddrEccUncorrectable);
    expected["BW_TSB_ECC_LAST_PAGE"] = 32'(AddrEccLastPage);
    expected["BW_TSB_IRQ_STATUS"] = 32'(AddrIrqStatus);
    expected["BW_TSB_IRQ_ENABLE"] = 32'(AddrIrqEnable);
    expected["BW_TSB_IRQ_PENDING"] = 32'(AddrIrqPending);
    expected["BW_TSB_OVERLOAD_ENTRIES"] = 32'(AddrOverloadEntries);
    expected["BW_TSB_HOLD_CYCLES"] = 32'(AddrHoldCycles);
    expected["BW_TSB_SLICES_TRUNCATED"] = 32'(AddrSlicesTruncated);
    expected["BW_TSB_FORCED_CLOSES"] = 32'(AddrForcedCloses);
    expected["BW_TSB_TRIG_ACCEPTED"] = 32'(AddrTrigAccepted);
    expected["BW_TSB_TRIG_LATE"] = 32'(AddrTrigLate);
    expected["BW_TSB_TRIG_OVERFLOWED"] = 32'(AddrTrigOverflowed);
    expected["BW_TSB_TRIG_IGNORED"] = 32'(AddrTrigIgnored);
    expected["BW_TSB_ID_RESET"] = 32'(ResetId);
    expected["BW_TSB_VERSION_RESET"] = 32'(ResetVersion);
    expected["BW_TSB_LINK_TIMEOUT_RESET"] = 32'(ResetLinkTimeout);
    expected["BW_TSB_TRIGGER_LATENCY_RESET"] = 32'(ResetTriggerLatency);
    expected["BW_TSB_STAGE_SLICE_TICKS_RESET"] = 32'(ResetStageSliceTicks);
    expected["BW_TSB_STAGE_WINDOW_RESET"] = 32'(ResetStageWindow);
    expected["BW_TSB_STAGE_LINK_MASK_RESET"] = 32'(ResetStageLinkMask);
    expected["BW_TSB_STAGE_UPLINKS_RESET"] = 32'(ResetStageUplinks);
    expected["BW_TSB_STAGE_HIGH_RESET"] = 32'(ResetStageHigh);
    expected["BW_TSB_STAGE_LOW_RESET"] = 32'(ResetStageLow);
    expected["BW_TSB_PAGES_FREE_RESET"] = 32'(ResetPagesFree);
    expected["BW_TSB_START_TIME_LO_MASK"] = 32'(MaskStartTimeLo);
    expected["BW_TSB_START_TIME_HI_MASK"] = 32'(MaskStartTimeHi);
    expected["BW_TSB_FIRST_SLICE_ID_MASK"] = 32'(MaskFirstSliceId);
    expected["BW_TSB_LINK_TIMEOUT_MASK"] = 32'(MaskLinkTimeout);
    expected["BW_TSB_TRIGGER_LATENCY_MASK"] = 32'(MaskTriggerLatency);
    expected["BW_TSB_STAGE_SLICE_TICKS_MASK"] = 32'(MaskStageSliceTicks);
    expected["BW_TSB_STAGE_WINDOW_MASK"] = 32'(MaskStageWindow);
    expected["BW_TSB_STAGE_LINK_MASK_MASK"] = 32'(MaskStageLinkMask);
    expected["BW_TSB_STAGE_MODE_MASK"] = 32'(MaskStageMode);
    expected["BW_TSB_STAGE_TRIGGER_MASK"] = 32'(MaskStageTrigger);
    expected["BW_TSB_STAGE_UPLINKS_MASK"] = 32'(MaskStageUplinks);
    expected["BW_TSB_STAGE_POLICY_MASK"] = 32'(MaskStagePolicy);
    expected["BW_TSB_STAGE_HIGH_MASK"] = 32'(MaskStageHigh);
    expected["BW_TSB_STAGE_LOW_MASK"] = 32'(MaskStageLow);
    expected["BW_TSB_LINK_SELECT_MASK"] = 32'(MaskLinkSelect);
    expected["BW_TSB_IRQ_MASK"] = 32'(MaskIrq);
    expected["BW_TSB_CONTROL_START_BIT"] = 32'(ControlStartBit);
    expected["BW_TSB_CONTROL_STOP_BIT"] = 32'(ControlStopBit);
    expected["BW_TSB_STATUS_RUNNING_BIT"] = 32'(StatusRunningBit);
    expected["BW_TSB_STATUS_DRAINED_BIT"] = 32'(StatusDrainedBit);
    expected["BW_TSB_STATUS_COMMIT_BUSY_BIT"] = 32'(StatusCommitBusyBit);
    expected["BW_TSB_STATUS_COMMIT_ARMED_BIT"] = 32'(StatusCommitArmedBit);
    expected["BW_TSB_STATUS_OPEN_SLICES_LSB"] = 32'(StatusOpenSlicesLsb);
    expected["BW_TSB_STATUS_OPEN_SLICES_WIDTH"] = 32'(StatusOpenSlicesW);
    expected["BW_TSB_STATUS_OVERLOAD_BIT"] = 32'(StatusOverloadBit);
    expected["BW_TSB_STATUS_HOLD_BIT"] = 32'(StatusHoldBit);
    expected["BW_TSB_STAGE_TRIGGER_BEFORE_LSB"] = 32'(StageTriggerBeforeLsb);
    expected["BW_TSB_STAGE_TRIGGER_AFTER_LSB"] = 32'(StageTriggerAfterLsb);
    expected["BW_TSB_STAGE_TRIGGER_WIDTH"] = 32'(StageTriggerW);
    expected["BW_TSB_COMMIT_STATUS_BUSY_BIT"] = 32'(CommitStatusBusyBit);
    expected["BW_TSB_COMMIT_STATUS_DONE_BIT"] = 32'(CommitStatusDoneBit);
    expected["BW_TSB_COMMIT_STATUS_ACCEPTED_BIT"] = 32'(CommitStatusAcceptedBit);
    expected["BW_TSB_COMMIT_STATUS_REASON_LSB"] = 32'(CommitStatusReasonLsb);
    expected["BW_TSB_COMMIT_STATUS_REASON_WIDTH"] = 32'(CommitStatusReasonW);
    expected["BW_TSB_COMMIT_STATUS_EPOCH_LSB"] = 32'(CommitStatusEpochLsb);
    expected["BW_TSB_EPOCH_OPENED_LSB"] = 32'(EpochOpenedLsb);
    expected["BW_TSB_EPOCH_EMITTED_LSB"] = 32'(EpochEmittedLsb);
    expected["BW_TSB_ECC_LAST_PAGE_VALID_BIT"] = 32'(EccLastPageValidBit);
    expected["BW_TSB_IRQ_COMMIT_ACCEPTED_BIT"] = 32'(IrqCommitAcceptedBit);
    expected["BW_TSB_IRQ_COMMIT_REFUSED_BIT"] = 32'(IrqCommitRefusedBit);
    expected["BW_TSB_IRQ_RUN_DRAINED_BIT"] = 32'(IrqRunDrainedBit);
    expected["BW_TSB_IRQ_ECC_CORRECTED_BIT"] = 32'(IrqEccCorrectedBit);
    expected["BW_TSB_IRQ_ECC_UNCORRECTABLE_BIT"] = 32'(IrqEccUncorrectableBit);
    expected["BW_TSB_IRQ_RX_ERROR_BIT"] = 32'(IrqRxErrorBit);
    expected["BW_TSB_IRQ_RX_OVERFLOW_BIT"] = 32'(IrqRxOverflowBit);
    expected["BW_TSB_IRQ_PAGES_LOST_BIT"] = 32'(IrqPagesLostBit);
    expected["BW_TSB_IRQ_LINK_TIMEOUT_BIT"] = 32'(IrqLinkTimeoutBit);
    expected["BW_TSB_IRQ_OVERLOAD_BIT"] = 32'(IrqOverloadBit);
    expected["BW_TSB_IRQ_TRIGGER_DROPPED_BIT"] = 32'(IrqTriggerDroppedBit);
    expected["BW_TSB_IRQ_WIDTH"] = 32'(IrqW);
    expected["BW_TSB_REASON_NONE"] = 32'(REASON_NONE);
    expected["BW_TSB_REASON_RANGE"] = 32'(REASON_RANGE);
    expected["BW_TSB_REASON_WINDOW_PAGES"] = 32'(REASON_WINDOW_PAGES);
    expected["BW_TSB_REASON_LOW_HIGH"] = 32'(REASON_LOW_HIGH);
    expected["BW_TSB_REASON_HEADROOM"] = 32'(REASON_HEADROOM);
    expected["BW_TSB_REASON_SLOTS"] = 32'(REASON_SLOTS);
    expected["BW_TSB_REASON_TARGET_OPENED"] = 32'(REASON_TARGET_OPENED);
    expected["BW_TSB_REASON_ARMED"] = 32'(REASON_ARMED);
    expected["BW_TSB_REASON_NOT_RUNNING"] = 32'(REASON_NOT_RUNNING);
    expected["BW_TSB_REASON_RETAINED_PAGES"] = 32'(REASON_RETAINED_PAGES);
    expected["BW_TSB_REASON_TARGET_NEAR"] = 32'(REASON_TARGET_NEAR);

    defines = 0;
    path = header_path();
    $display("tb_config_header: reading %s", path);
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s", path);
    end

    // Compare every numeric define with the package
    while ($fgets(
        line, file
    ) > 0) begin
      if ($sscanf(line, "%s %s %s", keyword, name, text) != 3 || keyword != "#define") begin
        continue;
      end
      if (name.len() == 0 || text[0] == "(") begin
        continue;
      end
      defines++;
      check(parse_value(text, value), $sformatf("%s has no numeric value: %s", name, text));
      check(expected.exists(name), $sformatf("%s is in the header but not in the package", name));
      if (expected.exists(name)) begin
        check(value == expected[name], $sformatf(
              "%s is 0x%0h in the header and 0x%0h in the package", name, value, expected[name]));
        seen[name] = 1'b1;
      end
    end
    $fclose(file);

    foreach (expected[key]) begin
      check(seen.exists(key), $sformatf("%s is in the package but not in the header", key));
    end
    $display("tb_config_header: %0d defines compared, %0d checks, %0d errors", defines, checks,
             errors);
    if (!$value$plusargs("TEST_NAME=%s", test_name)) begin
      test_name = "tb_config_header";
    end
    if (errors == 0 && checks > 0 && bw_sva_pkg::failures == 0) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $fatal(1, "%s failed with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
