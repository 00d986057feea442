package mnc_regs_pkg;

  localparam int unsigned NumCfgRegs = 10;

  // register offsets
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrVersion = 12'h004;
  localparam logic [11:0] AddrCtrl = 12'h008;
  localparam logic [11:0] AddrStatus = 12'h00C;
  localparam logic [11:0] AddrIrqStatus = 12'h010;
  localparam logic [11:0] AddrIrqEnable = 12'h014;
  localparam logic [11:0] AddrIrqCoalesce = 12'h018;
  localparam logic [11:0] AddrHaltClear = 12'h01C;
  localparam logic [11:0] AddrRetryLimit = 12'h020;
  localparam logic [11:0] AddrWdogLimit = 12'h024;
  localparam logic [11:0] AddrSchedBaseLo = 12'h028;
  localparam logic [11:0] AddrSchedBaseHi = 12'h02C;
  localparam logic [11:0] AddrSchedLoad = 12'h030;
  localparam logic [11:0] AddrCfgErr = 12'h034;
  localparam logic [11:0] AddrAlpha0 = 12'h040;
  localparam logic [11:0] AddrAlpha1 = 12'h044;
  localparam logic [11:0] AddrThresh = 12'h050;
  localparam logic [11:0] AddrEccQueue = 12'h060;
  localparam logic [11:0] AddrEccRing = 12'h064;
  localparam logic [11:0] AddrEccLog = 12'h068;
  localparam logic [11:0] AddrTmrMismatch = 12'h06C;
  localparam logic [11:0] AddrDescPush = 12'h0B0;
  localparam logic [11:0] AddrQueueStatus = 12'h0B4;
  localparam logic [11:0] AddrQueueSeq = 12'h0B8;
  localparam logic [11:0] AddrRingHead = 12'h0C0;
  localparam logic [11:0] AddrRingTail = 12'h0C4;
  localparam logic [11:0] AddrLogCount = 12'h0C8;

  localparam logic [31:0] IdValue = 32'h4D4E434C;
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd0;

  // configuration registers
  localparam int unsigned CfgCtrl = 0;
  localparam int unsigned CfgIrqEnable = 1;
  localparam int unsigned CfgIrqCoalesce = 2;
  localparam int unsigned CfgRetryLimit = 3;
  localparam int unsigned CfgWdogLimit = 4;
  localparam int unsigned CfgSchedBaseLo = 5;
  localparam int unsigned CfgSchedBaseHi = 6;
  localparam int unsigned CfgAlpha0 = 7;
  localparam int unsigned CfgAlpha1 = 8;
  localparam int unsigned CfgThresh = 9;

  localparam logic [NumCfgRegs-1:0][11:0] CfgAddr = {
    AddrThresh,
    AddrAlpha1,
    AddrAlpha0,
    AddrSchedBaseHi,
    AddrSchedBaseLo,
    AddrWdogLimit,
    AddrRetryLimit,
    AddrIrqCoalesce,
    AddrIrqEnable,
    AddrCtrl
  };

  localparam logic [NumCfgRegs-1:0][31:0] CfgMask = {
    32'h00FF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h0000_00FF,
    32'hFFFF_FFFF,
    32'h00FF_FFFF,
    32'h0000_00FF,
    32'hFFFF_001F,
    32'h0000_003F,
    32'h0000_0007
  };

  localparam logic [NumCfgRegs-1:0][31:0] CfgReset = {
    32'h0060_2008,
    32'hDEFF_DEFF,
    32'hCDEE_DEFF,
    32'h0000_0000,
    32'h0000_0000,
    32'h0010_0000,
    32'h0000_0002,
    32'h0000_0001,
    32'h0000_0000,
    32'h0000_0000
  };

endpackage
