// Murter-COT register map

package mrt_reg_pkg;

  localparam int unsigned RegAddrW = 12;

  // Identity, control and status
  localparam logic [RegAddrW-1:0] AddrId = 12'h000;
  localparam logic [RegAddrW-1:0] AddrCtrl = 12'h004;
  localparam logic [RegAddrW-1:0] AddrStatus = 12'h008;
  localparam logic [RegAddrW-1:0] AddrIrqStatus = 12'h00C;
  localparam logic [RegAddrW-1:0] AddrIrqEnable = 12'h010;

  // Reference
  localparam logic [RegAddrW-1:0] AddrVboot = 12'h020;
  localparam logic [RegAddrW-1:0] AddrVidTarget = 12'h024;
  localparam logic [RegAddrW-1:0] AddrRefCfg = 12'h028;
  localparam logic [RegAddrW-1:0] AddrRefStatus = 12'h02C;

  // Loop group (shadowed)
  localparam logic [RegAddrW-1:0] AddrPidKp = 12'h040;
  localparam logic [RegAddrW-1:0] AddrPidKi = 12'h044;
  localparam logic [RegAddrW-1:0] AddrPidKd = 12'h048;
  localparam logic [RegAddrW-1:0] AddrPidIntLimit = 12'h04C;
  localparam logic [RegAddrW-1:0] AddrBoostCfg = 12'h050;
  localparam logic [RegAddrW-1:0] AddrRamp1Cfg = 12'h054;
  localparam logic [RegAddrW-1:0] AddrRamp2Cfg = 12'h058;
  localparam logic [RegAddrW-1:0] AddrRamp2Floor = 12'h05C;

  // Timing group (shadowed)
  localparam logic [RegAddrW-1:0] AddrTsw = 12'h060;
  localparam logic [RegAddrW-1:0] AddrPulseCfg = 12'h064;
  localparam logic [RegAddrW-1:0] AddrPhaseEn = 12'h068;
  localparam logic [RegAddrW-1:0] AddrInsOffsetLo = 12'h06C;
  localparam logic [RegAddrW-1:0] AddrInsOffsetHi = 12'h070;
  localparam logic [RegAddrW-1:0] AddrTonStatus = 12'h074;

  // Limits group (shadowed, applied at once on commit)
  localparam logic [RegAddrW-1:0] AddrOvCfg = 12'h080;
  localparam logic [RegAddrW-1:0] AddrUvCfg = 12'h084;
  localparam logic [RegAddrW-1:0] AddrOcPhaseCfg = 12'h088;
  localparam logic [RegAddrW-1:0] AddrOcTotalCfg = 12'h08C;
  localparam logic [RegAddrW-1:0] AddrOtCfg = 12'h090;
  localparam logic [RegAddrW-1:0] AddrHiccupCfg = 12'h094;
  localparam logic [RegAddrW-1:0] AddrShedCfg = 12'h098;
  localparam logic [RegAddrW-1:0] AddrShedDwell = 12'h09C;

  // Current-sense group (shadowed), eight per-phase words
  localparam logic [RegAddrW-1:0] AddrIsnsCal0 = 12'h0A0;
  localparam logic [RegAddrW-1:0] AddrShareCfg = 12'h0C0;

  // Limits group, valley current limit
  localparam logic [RegAddrW-1:0] AddrIlimCfg = 12'h0C4;

  // Calibration
  localparam logic [RegAddrW-1:0] AddrCalCtrl = 12'h100;
  localparam logic [RegAddrW-1:0] AddrCalStatus = 12'h104;
  localparam logic [RegAddrW-1:0] AddrCalResult = 12'h108;
  localparam logic [RegAddrW-1:0] AddrCalCfg = 12'h10C;
  localparam logic [RegAddrW-1:0] AddrCalTarget = 12'h110;
  localparam logic [RegAddrW-1:0] AddrCalLimits = 12'h114;
  localparam logic [RegAddrW-1:0] AddrCalTable0 = 12'h120;
  localparam logic [RegAddrW-1:0] AddrCalCount0 = 12'h150;

  // Cause log
  localparam logic [RegAddrW-1:0] AddrLogStatus = 12'h180;
  localparam logic [RegAddrW-1:0] AddrLogTime = 12'h184;
  localparam logic [RegAddrW-1:0] AddrLogEntry = 12'h188;
  localparam logic [RegAddrW-1:0] AddrLogPop = 12'h18C;

  // Phase state and telemetry
  localparam logic [RegAddrW-1:0] AddrPhaseState = 12'h1A0;
  localparam logic [RegAddrW-1:0] AddrTelPhase0 = 12'h1C0;
  localparam logic [RegAddrW-1:0] AddrTelTotal = 12'h1E0;
  localparam logic [RegAddrW-1:0] AddrTelVin = 12'h1E4;
  localparam logic [RegAddrW-1:0] AddrTelTemp = 12'h1E8;
  localparam logic [RegAddrW-1:0] AddrTelPeakClr = 12'h1EC;

  // Design code MR, release 1.1
  localparam logic [31:0] IdValue = 32'h4D52_0101;

endpackage
