// Register map

  // Register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegBuild = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegCmd = 12'h00C;
  localparam logic [11:0] RegStatus = 12'h010;
  localparam logic [11:0] RegIntStatus = 12'h014;
  localparam logic [11:0] RegIntEnable = 12'h018;
  localparam logic [11:0] RegEpoch = 12'h01C;
  localparam logic [11:0] RegPeriod = 12'h020;
  localparam logic [11:0] RegThreshold = 12'h024;
  localparam logic [11:0] RegMode = 12'h028;
  localparam logic [11:0] RegKeyMask0 = 12'h030;
  localparam logic [11:0] RegKeyMask3 = 12'h03C;
  localparam logic [11:0] RegSeed0 = 12'h040;
  localparam logic [11:0] RegDrainBaseLo = 12'h050;
  localparam logic [11:0] RegDrainBaseHi = 12'h054;
  localparam logic [11:0] RegDrainErrAddrLo = 12'h058;
  localparam logic [11:0] RegDrainErrAddrHi = 12'h05C;
  localparam logic [11:0] RegLastEpoch = 12'h060;
  localparam logic [11:0] RegUpdates = 12'h080;
  localparam logic [11:0] RegStallCycles = 12'h084;
  localparam logic [11:0] RegFolds = 12'h088;
  localparam logic [11:0] RegHeldSwaps = 12'h08C;
  localparam logic [11:0] RegReports = 12'h090;
  localparam logic [11:0] RegFilterEvictions = 12'h094;
  localparam logic [11:0] RegDrainErrors = 12'h098;

  // Register fields
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlTimerEn = 1;
  localparam int unsigned CtrlTickEn = 2;
  localparam int unsigned CmdSwap = 0;
  localparam int unsigned CmdApply = 1;
  localparam int unsigned StatusClearing = 0;
  localparam int unsigned StatusSwapBusy = 1;
  localparam int unsigned StatusDraining = 2;
  localparam int unsigned StatusHeld = 3;
  localparam int unsigned StatusApplyPending = 4;
  localparam int unsigned StatusImageBad = 5;
  localparam int unsigned StatusIdle = 6;
  localparam int unsigned StatusActiveCopy = 7;
  localparam int unsigned IntDrainDone = 0;
  localparam int unsigned IntDrainErr = 1;
  localparam int unsigned IntFilterEvict = 2;
  localparam int unsigned IntSwapHeld = 3;
  localparam int unsigned IntSwap = 4;
  localparam int unsigned IntBits = 5;

  // Timer period range
  localparam int unsigned PeriodMin = 40000;
  localparam int unsigned PeriodMax = 20000000;

  // Value that PERIOD stores for a write, clamped to its range
  function automatic logic [31:0] clamp_period(logic [31:0] value);
    if (value < PeriodMin) begin
      return PeriodMin;
    end
    if (value > PeriodMax) begin
      return PeriodMax;
    end
    return value;
  endfunction
