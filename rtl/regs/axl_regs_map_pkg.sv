// Axial-L2C register map constants: word index (byte offset / 4) of every register,
// least significant bit and width of every field.
// Generated from rtl/regs/axl_l2c_regs.rdl by rtl/regs/axl_regs_gen.py (make regs-gen).
// Do not edit; doc/registers.rst is the register map.
package axl_regs_map_pkg;

  // Every register and field is listed; one module of the register file uses a part.
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned MapWordW = 10;  // word index width of the 4 KiB window

  // Identification (0x000)
  localparam logic [MapWordW-1:0] RegId = 10'h000;
  localparam int unsigned IdValueLsb = 0;
  localparam int unsigned IdValueW = 32;

  // Register map version (0x004)
  localparam logic [MapWordW-1:0] RegVersion = 10'h001;
  localparam int unsigned VersionMinorLsb = 0;
  localparam int unsigned VersionMinorW = 16;
  localparam int unsigned VersionMajorLsb = 16;
  localparam int unsigned VersionMajorW = 16;

  // Configuration 0 (0x008)
  localparam logic [MapWordW-1:0] RegConfig0 = 10'h002;
  localparam int unsigned Config0NumPortsLsb = 0;
  localparam int unsigned Config0NumPortsW = 4;
  localparam int unsigned Config0NumBanksLsb = 4;
  localparam int unsigned Config0NumBanksW = 4;
  localparam int unsigned Config0NumWaysLsb = 8;
  localparam int unsigned Config0NumWaysW = 5;
  localparam int unsigned Config0NumPartsLsb = 16;
  localparam int unsigned Config0NumPartsW = 4;
  localparam int unsigned Config0SetsLog2Lsb = 20;
  localparam int unsigned Config0SetsLog2W = 4;
  localparam int unsigned Config0CacheKibLog2Lsb = 24;
  localparam int unsigned Config0CacheKibLog2W = 4;

  // Configuration 1 (0x00C)
  localparam logic [MapWordW-1:0] RegConfig1 = 10'h003;
  localparam int unsigned Config1NumMshrLsb = 0;
  localparam int unsigned Config1NumMshrW = 5;
  localparam int unsigned Config1NumWbLsb = 8;
  localparam int unsigned Config1NumWbW = 4;
  localparam int unsigned Config1NumStreamsLsb = 12;
  localparam int unsigned Config1NumStreamsW = 5;
  localparam int unsigned Config1PfBudgetLsb = 17;
  localparam int unsigned Config1PfBudgetW = 7;
  localparam int unsigned Config1NumMemPortsLsb = 24;
  localparam int unsigned Config1NumMemPortsW = 2;
  localparam int unsigned Config1PortWidthLsb = 26;
  localparam int unsigned Config1PortWidthW = 2;
  localparam int unsigned Config1MemWidthLsb = 28;
  localparam int unsigned Config1MemWidthW = 2;

  // Control (0x010)
  localparam logic [MapWordW-1:0] RegCtrl = 10'h004;
  localparam int unsigned CtrlPfEnableLsb = 0;
  localparam int unsigned CtrlPfEnableW = 1;
  localparam int unsigned CtrlScrubEnableLsb = 1;
  localparam int unsigned CtrlScrubEnableW = 1;

  // Scrub interval (0x014)
  localparam logic [MapWordW-1:0] RegScrubInterval = 10'h005;
  localparam int unsigned ScrubIntervalIntervalLsb = 0;
  localparam int unsigned ScrubIntervalIntervalW = 16;

  // Bank hash mask 0 (0x018)
  localparam logic [MapWordW-1:0] RegHashMask0 = 10'h006;
  localparam int unsigned HashMask0MaskLsb = 0;
  localparam int unsigned HashMask0MaskW = 32;

  // Bank hash mask 1 (0x01C)
  localparam logic [MapWordW-1:0] RegHashMask1 = 10'h007;
  localparam int unsigned HashMask1MaskLsb = 0;
  localparam int unsigned HashMask1MaskW = 32;

  // Crossbar port weights (0x020)
  localparam logic [MapWordW-1:0] RegPortWeight = 10'h008;
  localparam int unsigned PortWeightW0Lsb = 0;
  localparam int unsigned PortWeightW0W = 4;
  localparam int unsigned PortWeightW1Lsb = 4;
  localparam int unsigned PortWeightW1W = 4;
  localparam int unsigned PortWeightW2Lsb = 8;
  localparam int unsigned PortWeightW2W = 4;
  localparam int unsigned PortWeightW3Lsb = 12;
  localparam int unsigned PortWeightW3W = 4;

  // Scratchpad ways (0x024)
  localparam logic [MapWordW-1:0] RegSpmWays = 10'h009;
  localparam int unsigned SpmWaysWaysLsb = 0;
  localparam int unsigned SpmWaysWaysW = 16;

  // Scratchpad base, low (0x028)
  localparam logic [MapWordW-1:0] RegSpmBaseLo = 10'h00A;
  localparam int unsigned SpmBaseLoBaseLsb = 0;
  localparam int unsigned SpmBaseLoBaseW = 32;

  // Scratchpad base, high (0x02C)
  localparam logic [MapWordW-1:0] RegSpmBaseHi = 10'h00B;
  localparam int unsigned SpmBaseHiBaseLsb = 0;
  localparam int unsigned SpmBaseHiBaseW = 8;

  // Prefetch control (0x030)
  localparam logic [MapWordW-1:0] RegPfCtrl = 10'h00C;
  localparam int unsigned PfCtrlPartEnableLsb = 0;
  localparam int unsigned PfCtrlPartEnableW = 8;
  localparam int unsigned PfCtrlStreamsLsb = 8;
  localparam int unsigned PfCtrlStreamsW = 5;
  localparam int unsigned PfCtrlMshrReserveLsb = 16;
  localparam int unsigned PfCtrlMshrReserveW = 5;

  // Prefetch depth and budget (0x034)
  localparam logic [MapWordW-1:0] RegPfDepth = 10'h00D;
  localparam int unsigned PfDepthMaxDepthLsb = 0;
  localparam int unsigned PfDepthMaxDepthW = 7;
  localparam int unsigned PfDepthBudgetLsb = 8;
  localparam int unsigned PfDepthBudgetW = 7;

  // Write-back attributes (0x038)
  localparam logic [MapWordW-1:0] RegWbAttr = 10'h00E;
  localparam int unsigned WbAttrQosLsb = 0;
  localparam int unsigned WbAttrQosW = 4;
  localparam int unsigned WbAttrProtLsb = 4;
  localparam int unsigned WbAttrProtW = 3;

  // Partition way mask (0x040 + 0x4 n)
  localparam logic [MapWordW-1:0] RegPartWays = 10'h010;
  localparam int unsigned RegPartWaysNum = 8;
  localparam int unsigned RegPartWaysStride = 1;  // words
  localparam int unsigned PartWaysWaysLsb = 0;
  localparam int unsigned PartWaysWaysW = 16;

  // Port default partition and prefetch hint (0x060 + 0x4 n)
  localparam logic [MapWordW-1:0] RegPortUser = 10'h018;
  localparam int unsigned RegPortUserNum = 4;
  localparam int unsigned RegPortUserStride = 1;  // words
  localparam int unsigned PortUserPartLsb = 0;
  localparam int unsigned PortUserPartW = 3;
  localparam int unsigned PortUserHintLsb = 3;
  localparam int unsigned PortUserHintW = 2;
  localparam int unsigned PortUserEnLsb = 31;
  localparam int unsigned PortUserEnW = 1;

  // Maintenance command (0x080)
  localparam logic [MapWordW-1:0] RegMntCmd = 10'h020;
  localparam int unsigned MntCmdOpLsb = 0;
  localparam int unsigned MntCmdOpW = 2;
  localparam int unsigned MntCmdScopeLsb = 2;
  localparam int unsigned MntCmdScopeW = 3;
  localparam int unsigned MntCmdGoLsb = 31;
  localparam int unsigned MntCmdGoW = 1;

  // Maintenance range start, low (0x084)
  localparam logic [MapWordW-1:0] RegMntAddrLo = 10'h021;
  localparam int unsigned MntAddrLoAddrLsb = 6;
  localparam int unsigned MntAddrLoAddrW = 26;

  // Maintenance range start, high (0x088)
  localparam logic [MapWordW-1:0] RegMntAddrHi = 10'h022;
  localparam int unsigned MntAddrHiAddrLsb = 0;
  localparam int unsigned MntAddrHiAddrW = 8;

  // Maintenance range end, low (0x08C)
  localparam logic [MapWordW-1:0] RegMntAddrEndLo = 10'h023;
  localparam int unsigned MntAddrEndLoAddrLsb = 6;
  localparam int unsigned MntAddrEndLoAddrW = 26;

  // Maintenance range end, high (0x090)
  localparam logic [MapWordW-1:0] RegMntAddrEndHi = 10'h024;
  localparam int unsigned MntAddrEndHiAddrLsb = 0;
  localparam int unsigned MntAddrEndHiAddrW = 8;

  // Maintenance set and way (0x094)
  localparam logic [MapWordW-1:0] RegMntSetway = 10'h025;
  localparam int unsigned MntSetwayWayLsb = 0;
  localparam int unsigned MntSetwayWayW = 4;
  localparam int unsigned MntSetwayBankLsb = 4;
  localparam int unsigned MntSetwayBankW = 2;
  localparam int unsigned MntSetwaySetLsb = 8;
  localparam int unsigned MntSetwaySetW = 16;

  // Maintenance partition (0x098)
  localparam logic [MapWordW-1:0] RegMntPart = 10'h026;
  localparam int unsigned MntPartPartLsb = 0;
  localparam int unsigned MntPartPartW = 3;

  // Maintenance status (0x09C)
  localparam logic [MapWordW-1:0] RegMntStatus = 10'h027;
  localparam int unsigned MntStatusQueueFullLsb = 0;
  localparam int unsigned MntStatusQueueFullW = 1;
  localparam int unsigned MntStatusBusyLsb = 1;
  localparam int unsigned MntStatusBusyW = 1;
  localparam int unsigned MntStatusDrainBusyLsb = 2;
  localparam int unsigned MntStatusDrainBusyW = 1;
  localparam int unsigned MntStatusSpmDrainLsb = 3;
  localparam int unsigned MntStatusSpmDrainW = 1;
  localparam int unsigned MntStatusDoneCountLsb = 16;
  localparam int unsigned MntStatusDoneCountW = 16;

  // Maintenance way mask (0x0A0)
  localparam logic [MapWordW-1:0] RegMntWays = 10'h028;
  localparam int unsigned MntWaysWaysLsb = 0;
  localparam int unsigned MntWaysWaysW = 16;

  // Maintenance completion status (0x0A4)
  localparam logic [MapWordW-1:0] RegMntResult = 10'h029;
  localparam int unsigned MntResultRespLsb = 0;
  localparam int unsigned MntResultRespW = 2;
  localparam int unsigned MntResultHwLsb = 2;
  localparam int unsigned MntResultHwW = 1;
  localparam int unsigned MntResultErrLsb = 8;
  localparam int unsigned MntResultErrW = 1;
  localparam int unsigned MntResultErrRespLsb = 9;
  localparam int unsigned MntResultErrRespW = 2;
  localparam int unsigned MntResultErrIndexLsb = 16;
  localparam int unsigned MntResultErrIndexW = 16;

  // Error record status (queue head) (0x0C0)
  localparam logic [MapWordW-1:0] RegErrStatus = 10'h030;
  localparam int unsigned ErrStatusVLsb = 0;
  localparam int unsigned ErrStatusVW = 1;
  localparam int unsigned ErrStatusOfLsb = 1;
  localparam int unsigned ErrStatusOfW = 1;
  localparam int unsigned ErrStatusUeLsb = 2;
  localparam int unsigned ErrStatusUeW = 1;
  localparam int unsigned ErrStatusCeLsb = 3;
  localparam int unsigned ErrStatusCeW = 1;
  localparam int unsigned ErrStatusKindLsb = 4;
  localparam int unsigned ErrStatusKindW = 3;
  localparam int unsigned ErrStatusSrcLsb = 8;
  localparam int unsigned ErrStatusSrcW = 3;
  localparam int unsigned ErrStatusCountLsb = 12;
  localparam int unsigned ErrStatusCountW = 3;

  // Error record address, low (0x0C4)
  localparam logic [MapWordW-1:0] RegErrAddrLo = 10'h031;
  localparam int unsigned ErrAddrLoAddrLsb = 6;
  localparam int unsigned ErrAddrLoAddrW = 26;

  // Error record address, high (0x0C8)
  localparam logic [MapWordW-1:0] RegErrAddrHi = 10'h032;
  localparam int unsigned ErrAddrHiAddrLsb = 0;
  localparam int unsigned ErrAddrHiAddrW = 8;

  // Error record syndrome and location (0x0CC)
  localparam logic [MapWordW-1:0] RegErrMisc = 10'h033;
  localparam int unsigned ErrMiscSyndromeLsb = 0;
  localparam int unsigned ErrMiscSyndromeW = 8;
  localparam int unsigned ErrMiscWordLsb = 8;
  localparam int unsigned ErrMiscWordW = 3;
  localparam int unsigned ErrMiscWayLsb = 12;
  localparam int unsigned ErrMiscWayW = 4;
  localparam int unsigned ErrMiscBankLsb = 16;
  localparam int unsigned ErrMiscBankW = 2;

  // Lost error records (0x0D0)
  localparam logic [MapWordW-1:0] RegErrLost = 10'h034;
  localparam int unsigned ErrLostCountLsb = 0;
  localparam int unsigned ErrLostCountW = 16;

  // Corrected-error threshold (0x0D4)
  localparam logic [MapWordW-1:0] RegErrCeThresh = 10'h035;
  localparam int unsigned ErrCeThreshThreshLsb = 0;
  localparam int unsigned ErrCeThreshThreshW = 16;

  // Corrected errors of a bank (0x0E0 + 0x4 n)
  localparam logic [MapWordW-1:0] RegErrCeCount = 10'h038;
  localparam int unsigned RegErrCeCountNum = 4;
  localparam int unsigned RegErrCeCountStride = 1;  // words
  localparam int unsigned ErrCeCountCountLsb = 0;
  localparam int unsigned ErrCeCountCountW = 16;

  // Interrupt status (0x100)
  localparam logic [MapWordW-1:0] RegIrqStatus = 10'h040;
  localparam int unsigned IrqStatusErrCorrLsb = 0;
  localparam int unsigned IrqStatusErrCorrW = 1;
  localparam int unsigned IrqStatusErrUncorrLsb = 1;
  localparam int unsigned IrqStatusErrUncorrW = 1;
  localparam int unsigned IrqStatusMntDoneLsb = 2;
  localparam int unsigned IrqStatusMntDoneW = 1;
  localparam int unsigned IrqStatusDrainDoneLsb = 3;
  localparam int unsigned IrqStatusDrainDoneW = 1;
  localparam int unsigned IrqStatusCeThreshLsb = 4;
  localparam int unsigned IrqStatusCeThreshW = 1;
  localparam int unsigned IrqStatusErrOvfLsb = 5;
  localparam int unsigned IrqStatusErrOvfW = 1;
  localparam int unsigned IrqStatusMntErrLsb = 6;
  localparam int unsigned IrqStatusMntErrW = 1;
  localparam int unsigned IrqStatusInjDoneLsb = 7;
  localparam int unsigned IrqStatusInjDoneW = 1;

  // Interrupt enable (same positions as IRQ_STATUS) (0x104)
  localparam logic [MapWordW-1:0] RegIrqEnable = 10'h041;
  localparam int unsigned IrqEnableErrCorrLsb = 0;
  localparam int unsigned IrqEnableErrCorrW = 1;
  localparam int unsigned IrqEnableErrUncorrLsb = 1;
  localparam int unsigned IrqEnableErrUncorrW = 1;
  localparam int unsigned IrqEnableMntDoneLsb = 2;
  localparam int unsigned IrqEnableMntDoneW = 1;
  localparam int unsigned IrqEnableDrainDoneLsb = 3;
  localparam int unsigned IrqEnableDrainDoneW = 1;
  localparam int unsigned IrqEnableCeThreshLsb = 4;
  localparam int unsigned IrqEnableCeThreshW = 1;
  localparam int unsigned IrqEnableErrOvfLsb = 5;
  localparam int unsigned IrqEnableErrOvfW = 1;
  localparam int unsigned IrqEnableMntErrLsb = 6;
  localparam int unsigned IrqEnableMntErrW = 1;
  localparam int unsigned IrqEnableInjDoneLsb = 7;
  localparam int unsigned IrqEnableInjDoneW = 1;

  // Error injection arm (0x140)
  localparam logic [MapWordW-1:0] RegInjCtrl = 10'h050;
  localparam int unsigned InjCtrlTagLsb = 0;
  localparam int unsigned InjCtrlTagW = 1;
  localparam int unsigned InjCtrlDblLsb = 1;
  localparam int unsigned InjCtrlDblW = 1;
  localparam int unsigned InjCtrlAtSetwayLsb = 2;
  localparam int unsigned InjCtrlAtSetwayW = 1;
  localparam int unsigned InjCtrlBankLsb = 4;
  localparam int unsigned InjCtrlBankW = 2;
  localparam int unsigned InjCtrlWordLsb = 8;
  localparam int unsigned InjCtrlWordW = 3;
  localparam int unsigned InjCtrlBitposLsb = 16;
  localparam int unsigned InjCtrlBitposW = 7;
  localparam int unsigned InjCtrlArmLsb = 31;
  localparam int unsigned InjCtrlArmW = 1;

  // Error injection set and way (0x144)
  localparam logic [MapWordW-1:0] RegInjSetway = 10'h051;
  localparam int unsigned InjSetwayWayLsb = 0;
  localparam int unsigned InjSetwayWayW = 4;
  localparam int unsigned InjSetwaySetLsb = 8;
  localparam int unsigned InjSetwaySetW = 16;

  // Error injection status (0x148)
  localparam logic [MapWordW-1:0] RegInjStatus = 10'h052;
  localparam int unsigned InjStatusPendingLsb = 0;
  localparam int unsigned InjStatusPendingW = 1;
  localparam int unsigned InjStatusDoneLsb = 1;
  localparam int unsigned InjStatusDoneW = 1;

  // Performance monitor control (0x200)
  localparam logic [MapWordW-1:0] RegPmuCtrl = 10'h080;
  localparam int unsigned PmuCtrlEnableLsb = 0;
  localparam int unsigned PmuCtrlEnableW = 1;
  localparam int unsigned PmuCtrlResetLsb = 1;
  localparam int unsigned PmuCtrlResetW = 1;

  // Performance counter overflow (0x204)
  localparam logic [MapWordW-1:0] RegPmuOvf = 10'h081;
  localparam int unsigned PmuOvfOvfLsb = 0;
  localparam int unsigned PmuOvfOvfW = 8;

  // Event select (0x280 + 0x10 n)
  localparam logic [MapWordW-1:0] RegPmuEvtsel = 10'h0A0;
  localparam int unsigned RegPmuEvtselNum = 8;
  localparam int unsigned RegPmuEvtselStride = 4;  // words
  localparam int unsigned PmuEvtselEventLsb = 0;
  localparam int unsigned PmuEvtselEventW = 5;
  localparam int unsigned PmuEvtselSrcMaskLsb = 8;
  localparam int unsigned PmuEvtselSrcMaskW = 6;
  localparam int unsigned PmuEvtselPartMaskLsb = 16;
  localparam int unsigned PmuEvtselPartMaskW = 8;

  // Counter, low (0x284 + 0x10 n)
  localparam logic [MapWordW-1:0] RegPmuCntLo = 10'h0A1;
  localparam int unsigned RegPmuCntLoNum = 8;
  localparam int unsigned RegPmuCntLoStride = 4;  // words
  localparam int unsigned PmuCntLoCountLsb = 0;
  localparam int unsigned PmuCntLoCountW = 32;

  // Counter, high (0x288 + 0x10 n)
  localparam logic [MapWordW-1:0] RegPmuCntHi = 10'h0A2;
  localparam int unsigned RegPmuCntHiNum = 8;
  localparam int unsigned RegPmuCntHiStride = 4;  // words
  localparam int unsigned PmuCntHiCountLsb = 0;
  localparam int unsigned PmuCntHiCountW = 16;

  // Partition occupancy (0x300 + 0x4 n)
  localparam logic [MapWordW-1:0] RegPmuOcc = 10'h0C0;
  localparam int unsigned RegPmuOccNum = 8;
  localparam int unsigned RegPmuOccStride = 1;  // words
  localparam int unsigned PmuOccLinesLsb = 0;
  localparam int unsigned PmuOccLinesW = 16;

  /* verilator lint_on UNUSEDPARAM */

endpackage
