// Birdwing-TSB register map

package bw_reg_pkg;

  localparam int unsigned RegAddrW = 12;
  localparam int unsigned RegDataW = 32;

  typedef logic [RegAddrW-1:0] reg_addr_t;
  typedef logic [RegDataW-1:0] reg_data_t;

  // Configuration registers
  localparam reg_addr_t AddrId = 12'h000;
  localparam reg_addr_t AddrVersion = 12'h004;
  localparam reg_addr_t AddrControl = 12'h008;
  localparam reg_addr_t AddrStatus = 12'h00C;
  localparam reg_addr_t AddrStartTimeLo = 12'h010;
  localparam reg_addr_t AddrStartTimeHi = 12'h014;
  localparam reg_addr_t AddrFirstSliceId = 12'h018;
  localparam reg_addr_t AddrLinkTimeout = 12'h01C;
  localparam reg_addr_t AddrTriggerLatency = 12'h020;
  localparam reg_addr_t AddrStageSliceTicks = 12'h040;
  localparam reg_addr_t AddrStageWindow = 12'h044;
  localparam reg_addr_t AddrStageLinkMask = 12'h048;
  localparam reg_addr_t AddrStageMode = 12'h04C;
  localparam reg_addr_t AddrStageTrigger = 12'h050;
  localparam reg_addr_t AddrStageUplinks = 12'h054;
  localparam reg_addr_t AddrStagePolicy = 12'h058;
  localparam reg_addr_t AddrStageHigh = 12'h05C;
  localparam reg_addr_t AddrStageLow = 12'h060;
  localparam reg_addr_t AddrCommit = 12'h070;
  localparam reg_addr_t AddrCommitStatus = 12'h074;
  localparam reg_addr_t AddrEpoch = 12'h078;
  localparam reg_addr_t AddrNewestSlice = 12'h07C;
  localparam reg_addr_t AddrPagesUsed = 12'h080;
  localparam reg_addr_t AddrPagesFree = 12'h084;
  localparam reg_addr_t AddrPagesLost = 12'h088;
  localparam reg_addr_t AddrPagesPeak = 12'h08C;
  localparam reg_addr_t AddrDeadLinks = 12'h090;
  localparam reg_addr_t AddrHoldLinks = 12'h094;

  // Monitor registers, 0x100 to 0x1FF
  localparam reg_addr_t AddrMonitorBase = 12'h100;
  localparam reg_addr_t AddrLinkSelect = 12'h100;
  localparam reg_addr_t AddrSnapPlaced = 12'h104;
  localparam reg_addr_t AddrSnapStale = 12'h108;
  localparam reg_addr_t AddrSnapMasked = 12'h10C;
  localparam reg_addr_t AddrSnapTruncated = 12'h110;
  localparam reg_addr_t AddrSnapPrerun = 12'h114;
  localparam reg_addr_t AddrSnapTimeouts = 12'h118;
  localparam reg_addr_t AddrSnapFrames = 12'h11C;
  localparam reg_addr_t AddrSnapHits = 12'h120;
  localparam reg_addr_t AddrSnapCrcErrors = 12'h124;
  localparam reg_addr_t AddrSnapFramingErrors = 12'h128;
  localparam reg_addr_t AddrSnapLockLosses = 12'h12C;
  localparam reg_addr_t AddrSnapTimestampErrors = 12'h130;
  localparam reg_addr_t AddrSnapOverflows = 12'h134;
  localparam reg_addr_t AddrSnapStatus = 12'h138;
  localparam reg_addr_t AddrHist = 12'h140;
  localparam int unsigned HistBins = 16;
  localparam reg_addr_t AddrHistClear = 12'h180;
  localparam reg_addr_t AddrWorstLatency = 12'h184;
  localparam reg_addr_t AddrEccCorrected = 12'h188;
  localparam reg_addr_t AddrEccUncorrectable = 12'h18C;
  localparam reg_addr_t AddrEccLastPage = 12'h190;
  localparam reg_addr_t AddrIrqStatus = 12'h1A0;
  localparam reg_addr_t AddrIrqEnable = 12'h1A4;
  localparam reg_addr_t AddrIrqPending = 12'h1A8;
  localparam reg_addr_t AddrOverloadEntries = 12'h1C0;
  localparam reg_addr_t AddrHoldCycles = 12'h1C4;
  localparam reg_addr_t AddrSlicesTruncated = 12'h1C8;
  localparam reg_addr_t AddrForcedCloses = 12'h1CC;
  localparam reg_addr_t AddrTrigAccepted = 12'h1D0;
  localparam reg_addr_t AddrTrigLate = 12'h1D4;
  localparam reg_addr_t AddrTrigOverflowed = 12'h1D8;
  localparam reg_addr_t AddrTrigIgnored = 12'h1DC;

  // Nonzero reset values
  localparam reg_data_t ResetId = 32'h4257_5453;
  localparam reg_data_t ResetVersion = 32'h0001_0000;
  localparam reg_data_t ResetLinkTimeout = 32'd120000;
  localparam reg_data_t ResetTriggerLatency = 32'd2000;
  localparam reg_data_t ResetStageSliceTicks = 32'd256;
  localparam reg_data_t ResetStageWindow = 32'd8;
  localparam reg_data_t ResetStageLinkMask = 32'h00FF_FFFF;
  localparam reg_data_t ResetStageUplinks = 32'd4;
  localparam reg_data_t ResetStageHigh = 32'd6144;
  localparam reg_data_t ResetStageLow = 32'd4096;
  localparam reg_data_t ResetPagesFree = 32'd8192;

  // Implemented RW bits
  localparam reg_data_t MaskStartTimeLo = 32'hFFFF_FFFF;
  localparam reg_data_t MaskStartTimeHi = 32'h0000_FFFF;
  localparam reg_data_t MaskFirstSliceId = 32'hFFFF_FFFF;
  localparam reg_data_t MaskLinkTimeout = 32'hFFFF_FFFF;
  localparam reg_data_t MaskTriggerLatency = 32'h0000_FFFF;
  localparam reg_data_t MaskStageSliceTicks = 32'h0000_1FFF;
  localparam reg_data_t MaskStageWindow = 32'h0000_001F;
  localparam reg_data_t MaskStageLinkMask = 32'h00FF_FFFF;
  localparam reg_data_t MaskStageMode = 32'h0000_0001;
  localparam reg_data_t MaskStageTrigger = 32'h03FF_03FF;
  localparam reg_data_t MaskStageUplinks = 32'h0000_0007;
  localparam reg_data_t MaskStagePolicy = 32'h0000_0001;
  localparam reg_data_t MaskStageHigh = 32'h0000_3FFF;
  localparam reg_data_t MaskStageLow = 32'h0000_3FFF;
  localparam reg_data_t MaskLinkSelect = 32'h0000_001F;
  localparam reg_data_t MaskIrq = 32'h0000_07FF;

  // CONTROL fields
  localparam int unsigned ControlStartBit = 0;
  localparam int unsigned ControlStopBit = 1;

  // STATUS fields
  localparam int unsigned StatusRunningBit = 0;
  localparam int unsigned StatusDrainedBit = 1;
  localparam int unsigned StatusCommitBusyBit = 2;
  localparam int unsigned StatusCommitArmedBit = 3;
  localparam int unsigned StatusOpenSlicesLsb = 8;
  localparam int unsigned StatusOpenSlicesW = 5;
  localparam int unsigned StatusOverloadBit = 16;
  localparam int unsigned StatusHoldBit = 17;

  // STAGE_TRIGGER fields
  localparam int unsigned StageTriggerBeforeLsb = 0;
  localparam int unsigned StageTriggerAfterLsb = 16;
  localparam int unsigned StageTriggerW = 10;

  // COMMIT_STATUS fields
  localparam int unsigned CommitStatusBusyBit = 0;
  localparam int unsigned CommitStatusDoneBit = 1;
  localparam int unsigned CommitStatusAcceptedBit = 2;
  localparam int unsigned CommitStatusReasonLsb = 4;
  localparam int unsigned CommitStatusReasonW = 4;
  localparam int unsigned CommitStatusEpochLsb = 16;

  // EPOCH fields
  localparam int unsigned EpochOpenedLsb = 0;
  localparam int unsigned EpochEmittedLsb = 16;

  // ECC_LAST_PAGE fields
  localparam int unsigned EccLastPageValidBit = 31;

  // IRQ_STATUS, IRQ_ENABLE and IRQ_PENDING
  localparam int unsigned IrqCommitAcceptedBit = 0;
  localparam int unsigned IrqCommitRefusedBit = 1;
  localparam int unsigned IrqRunDrainedBit = 2;
  localparam int unsigned IrqEccCorrectedBit = 3;
  localparam int unsigned IrqEccUncorrectableBit = 4;
  localparam int unsigned IrqRxErrorBit = 5;
  localparam int unsigned IrqRxOverflowBit = 6;
  localparam int unsigned IrqPagesLostBit = 7;
  localparam int unsigned IrqLinkTimeoutBit = 8;
  localparam int unsigned IrqOverloadBit = 9;
  localparam int unsigned IrqTriggerDroppedBit = 10;
  localparam int unsigned IrqW = 11;

endpackage
