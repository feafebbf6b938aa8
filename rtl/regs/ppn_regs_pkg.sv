package ppn_regs_pkg;

  localparam int unsigned OffsetW = 12;

  // global registers, byte offsets
  localparam logic [OffsetW-1:0] RegId = 12'h000;
  localparam logic [OffsetW-1:0] RegHwcfg = 12'h004;
  localparam logic [OffsetW-1:0] RegStatus = 12'h00C;
  localparam logic [OffsetW-1:0] RegSchedBankSel = 12'h010;
  localparam logic [OffsetW-1:0] RegCycleLen0 = 12'h014;
  localparam logic [OffsetW-1:0] RegCycleLen1 = 12'h018;
  localparam logic [OffsetW-1:0] RegCommitAtCycle = 12'h01C;
  localparam logic [OffsetW-1:0] RegCycleLo = 12'h020;
  localparam logic [OffsetW-1:0] RegCycleHi = 12'h024;
  localparam logic [OffsetW-1:0] RegTick = 12'h028;
  localparam logic [OffsetW-1:0] RegTimeLo = 12'h02C;
  localparam logic [OffsetW-1:0] RegTimeHi = 12'h030;
  localparam logic [OffsetW-1:0] RegResync = 12'h034;
  localparam logic [OffsetW-1:0] RegGuardClear = 12'h038;
  localparam logic [OffsetW-1:0] RegGuardLimit = 12'h03C;
  localparam logic [OffsetW-1:0] RegFaultLog = 12'h040;
  localparam logic [OffsetW-1:0] RegFaultLogCount = 12'h044;
  localparam logic [OffsetW-1:0] RegIrqStatus = 12'h048;
  localparam logic [OffsetW-1:0] RegIrqEnable = 12'h04C;
  localparam logic [OffsetW-1:0] RegTileRunning = 12'h050;
  localparam logic [OffsetW-1:0] RegTileStopped = 12'h054;
  localparam logic [OffsetW-1:0] RegTileCutoff = 12'h058;
  localparam logic [OffsetW-1:0] RegTileFailsilent = 12'h05C;
  localparam logic [OffsetW-1:0] RegBeStallLimit = 12'h060;
  localparam logic [OffsetW-1:0] RegEpochLo = 12'h064;
  localparam logic [OffsetW-1:0] RegEpochHi = 12'h068;
  localparam logic [OffsetW-1:0] RegEvalTick0 = 12'h070;
  localparam logic [OffsetW-1:0] RegEvalTick1 = 12'h074;
  localparam logic [OffsetW-1:0] RegDiagWeight = 12'h080;
  localparam logic [OffsetW-1:0] RegDiagDecay = 12'h084;
  localparam logic [OffsetW-1:0] RegDiagThreshold = 12'h088;
  localparam logic [OffsetW-1:0] RegDiagMargin = 12'h08C;
  localparam logic [OffsetW-1:0] RegDiagRecords = 12'h090;
  localparam logic [OffsetW-1:0] RegDiagNamed = 12'h094;
  localparam logic [OffsetW-1:0] RegDiagGroup = 12'h098;
  localparam logic [OffsetW-1:0] RegDiagSuspSel = 12'h09C;
  localparam logic [OffsetW-1:0] RegDiagSusp = 12'h0A0;
  localparam logic [OffsetW-1:0] RegFenceSet = 12'h0A4;
  localparam logic [OffsetW-1:0] RegFenceClear = 12'h0A8;
  localparam logic [OffsetW-1:0] RegFenced0 = 12'h0B0;
  localparam logic [OffsetW-1:0] RegFenced1 = 12'h0B4;
  localparam logic [OffsetW-1:0] RegFenced2 = 12'h0B8;
  localparam logic [OffsetW-1:0] RegContext = 12'h0C0;
  localparam logic [OffsetW-1:0] RegPwrTimeout = 12'h0C4;
  localparam logic [OffsetW-1:0] RegScrubCtrl = 12'h0C8;
  localparam logic [OffsetW-1:0] RegScrubCorrected = 12'h0CC;
  localparam logic [OffsetW-1:0] RegScrubFatal = 12'h0D0;
  localparam logic [OffsetW-1:0] RegScrubLast = 12'h0D4;

  // per-resource arrays, 4 bytes per resource
  localparam logic [2:0] ArrayFaultCount = 3'b010;
  localparam logic [2:0] ArrayFaultEvent = 3'b011;

  // IRQ_STATUS bits
  localparam int unsigned IrqW = 13;
  localparam int unsigned IrqCommitDone = 0;
  localparam int unsigned IrqCommitRefused = 1;
  localparam int unsigned IrqFaultLog = 2;
  localparam int unsigned IrqAmbiguous = 3;
  localparam int unsigned IrqTtStopped = 4;
  localparam int unsigned IrqCutOff = 5;
  localparam int unsigned IrqFenced = 6;
  localparam int unsigned IrqFenceRefused = 7;
  localparam int unsigned IrqScrubFatal = 8;
  localparam int unsigned IrqPower = 9;
  localparam int unsigned IrqMonOverrun = 10;
  localparam int unsigned IrqDecisionLost = 11;
  localparam int unsigned IrqFaultLogLost = 12;

  // reset values of the settings
  localparam logic [3:0] DiagWeightReset = 4'd1;
  localparam logic [3:0] DiagDecayReset = 4'd1;
  localparam logic [7:0] DiagThresholdReset = 8'd4;
  localparam logic [7:0] DiagMarginReset = 8'd2;
  localparam logic [15:0] PwrTimeoutReset = 16'd256;

  // per-tile counters, in register order from GUARD_VIOLATIONS on, PWR_STATE skipped
  localparam int unsigned NumTileCounters = 14;
  localparam int unsigned CountViolations = 0;
  localparam int unsigned CountBeDrops = 1;
  localparam int unsigned CountCollisions = 2;
  localparam int unsigned CountEccCorrected = 3;
  localparam int unsigned CountMonFails = 4;
  localparam int unsigned CountMonOverruns = 5;
  localparam int unsigned CountPwrDenies = 6;
  localparam int unsigned CountPwrTimeouts = 7;
  localparam int unsigned CountDecisionsLost = 8;
  localparam int unsigned CountSchedErrors = 9;
  localparam int unsigned CountRouteErrors = 10;
  localparam int unsigned CountBeDiscards = 11;
  localparam int unsigned CountBeRejects = 12;
  localparam int unsigned CountSingleCopy = 13;

endpackage
