// Register map

package qtm_reg_pkg;

  // The C header and the documents use every constant here, the RTL only some of them.
  /* verilator lint_off UNUSEDPARAM */

  // Identification
  localparam int unsigned IdValue = 'h5154_0100;
  localparam int unsigned ApbRegBytes = 4;
  localparam int unsigned LocWordBytes = 8;

  // APB register offsets
  localparam int unsigned RegId = 'h000;
  localparam int unsigned RegCtrl = 'h004;
  localparam int unsigned RegNodeId = 'h008;
  localparam int unsigned RegIncBase = 'h00C;
  localparam int unsigned RegLive = 'h010;
  localparam int unsigned RegProbation = 'h014;
  localparam int unsigned RegJoining = 'h018;
  localparam int unsigned RegStatus = 'h01C;
  localparam int unsigned RegSkewLimit = 'h020;
  localparam int unsigned RegMemReadTimeout = 'h024;
  localparam int unsigned RegMemWriteTimeout = 'h028;
  localparam int unsigned RegPioReadTimeout = 'h02C;
  localparam int unsigned RegAckTimeout = 'h030;
  localparam int unsigned RegRetryLimits = 'h034;
  localparam int unsigned RegLinkStallLimit = 'h038;
  localparam int unsigned RegHaltCause = 'h03C;
  localparam int unsigned RegHaltInfo = 'h040;
  localparam int unsigned RegSliceCtl = 'h044;
  localparam int unsigned RegDestCmd = 'h048;
  localparam int unsigned RegTest = 'h04C;
  localparam int unsigned RegAccIndex = 'h050;
  localparam int unsigned RegAccFlags = 'h054;
  localparam int unsigned RegAccBaseLo = 'h058;
  localparam int unsigned RegAccBaseHi = 'h05C;
  localparam int unsigned RegAccSize = 'h060;
  localparam int unsigned RegAccCmd = 'h064;
  localparam int unsigned RegPortCmd = 'h068;
  localparam int unsigned RegFirstErr = 'h070;
  localparam int unsigned RegFirstErrInfo = 'h074;
  localparam int unsigned RegFirstErrMask = 'h078;
  localparam int unsigned RegEvtIndex = 'h080;
  localparam int unsigned RegEvtCount = 'h084;
  localparam int unsigned RegEvtClear = 'h088;
  localparam int unsigned RegRingBaseLo = 'h090;
  localparam int unsigned RegRingBaseHi = 'h094;
  localparam int unsigned RegRingSize = 'h098;
  localparam int unsigned RegRdvBaseLo = 'h09C;
  localparam int unsigned RegRdvBaseHi = 'h0A0;
  localparam int unsigned RegEvtCounts = 'h100;
  localparam int unsigned EvtCountsEntries = 32;

  // ID
  localparam int unsigned IdMinorLsb = 0;
  localparam int unsigned IdMinorWidth = 8;
  localparam int unsigned IdMajorLsb = 8;
  localparam int unsigned IdMajorWidth = 8;
  localparam int unsigned IdCodeLsb = 16;
  localparam int unsigned IdCodeWidth = 16;

  // CTRL
  localparam int unsigned CtrlEnableLsb = 0;
  localparam int unsigned CtrlEnableWidth = 1;
  localparam int unsigned CtrlAllowSimplexLsb = 1;
  localparam int unsigned CtrlAllowSimplexWidth = 1;
  localparam int unsigned CtrlReset = 'h0000_0000;

  // NODE_ID and INC_BASE
  localparam int unsigned NodeIdNodeLsb = 0;
  localparam int unsigned NodeIdNodeWidth = 8;
  localparam int unsigned NodeIdReset = 'h0000_0000;
  localparam int unsigned IncBaseIncLsb = 0;
  localparam int unsigned IncBaseIncWidth = 8;
  localparam int unsigned IncBaseReset = 'h0000_0000;

  // LIVE, PROBATION and JOINING
  localparam int unsigned LiveMaskLsb = 0;
  localparam int unsigned LiveMaskWidth = 3;
  localparam int unsigned ProbationMaskLsb = 0;
  localparam int unsigned ProbationMaskWidth = 3;
  localparam int unsigned JoiningMaskLsb = 0;
  localparam int unsigned JoiningMaskWidth = 3;
  localparam int unsigned JoiningStartedLsb = 4;
  localparam int unsigned JoiningStartedWidth = 3;

  // STATUS
  localparam int unsigned StatusLiveLsb = 0;
  localparam int unsigned StatusLiveWidth = 3;
  localparam int unsigned StatusJoiningLsb = 4;
  localparam int unsigned StatusJoiningWidth = 3;
  localparam int unsigned StatusProbationLsb = 8;
  localparam int unsigned StatusProbationWidth = 3;
  localparam int unsigned StatusModeLsb = 12;
  localparam int unsigned StatusModeWidth = 2;
  localparam int unsigned StatusEnableLsb = 15;
  localparam int unsigned StatusEnableWidth = 1;
  localparam int unsigned StatusHaltLsb = 16;
  localparam int unsigned StatusHaltWidth = 1;

  // Limits, in clock cycles
  localparam int unsigned LimitValueLsb = 0;
  localparam int unsigned LimitValueWidth = 20;
  localparam int unsigned SkewLimitReset = 'h0006_DDD0;
  localparam int unsigned MemReadTimeoutReset = 'h0000_2000;
  localparam int unsigned MemWriteTimeoutReset = 'h0000_2000;
  localparam int unsigned PioReadTimeoutReset = 'h0008_0000;
  localparam int unsigned AckTimeoutReset = 'h0000_1000;
  localparam int unsigned LinkStallLimitReset = 'h0000_1000;

  // RETRY_LIMITS
  localparam int unsigned RetryLimitsSameLsb = 0;
  localparam int unsigned RetryLimitsSameWidth = 4;
  localparam int unsigned RetryLimitsOtherLsb = 8;
  localparam int unsigned RetryLimitsOtherWidth = 4;
  localparam int unsigned RetryLimitsReset = 'h0000_0303;

  // HALT_CAUSE and HALT_INFO
  localparam int unsigned HaltCauseHaltedLsb = 0;
  localparam int unsigned HaltCauseHaltedWidth = 1;
  localparam int unsigned HaltCauseMemberLsb = 1;
  localparam int unsigned HaltCauseMemberWidth = 1;
  localparam int unsigned HaltCauseFatalLsb = 2;
  localparam int unsigned HaltCauseFatalWidth = 1;
  localparam int unsigned HaltCauseCfgParityLsb = 3;
  localparam int unsigned HaltCauseCfgParityWidth = 1;
  localparam int unsigned HaltCauseCodeLsb = 8;
  localparam int unsigned HaltCauseCodeWidth = 5;
  localparam int unsigned HaltCauseSourceLsb = 16;
  localparam int unsigned HaltCauseSourceWidth = 8;
  localparam int unsigned HaltInfoInfoLsb = 0;
  localparam int unsigned HaltInfoInfoWidth = 24;

  // SLICE_CTL, one byte per slice
  localparam int unsigned SliceCtlStride = 8;
  localparam int unsigned SliceCtlSoftResetLsb = 0;
  localparam int unsigned SliceCtlSoftResetWidth = 1;
  localparam int unsigned SliceCtlForceClearLsb = 1;
  localparam int unsigned SliceCtlForceClearWidth = 1;
  localparam int unsigned SliceCtlVoteOutLsb = 2;
  localparam int unsigned SliceCtlVoteOutWidth = 1;
  localparam int unsigned SliceCtlInResetLsb = 4;
  localparam int unsigned SliceCtlInResetWidth = 1;
  localparam int unsigned SliceCtlBusyLsb = 5;
  localparam int unsigned SliceCtlBusyWidth = 1;

  // DEST_CMD
  localparam int unsigned DestCmdNodeLsb = 0;
  localparam int unsigned DestCmdNodeWidth = 8;
  localparam int unsigned DestCmdPortLsb = 8;
  localparam int unsigned DestCmdPortWidth = 1;
  localparam int unsigned DestCmdResetLsb = 9;
  localparam int unsigned DestCmdResetWidth = 1;
  localparam int unsigned DestCmdBusyLsb = 31;
  localparam int unsigned DestCmdBusyWidth = 1;

  // TEST
  localparam int unsigned TestCfgParityInjectLsb = 0;
  localparam int unsigned TestCfgParityInjectWidth = 1;

  // Access table staging
  localparam int unsigned AccIndexIndexLsb = 0;
  localparam int unsigned AccIndexIndexWidth = 9;
  localparam int unsigned AccFlagsValidLsb = 0;
  localparam int unsigned AccFlagsValidWidth = 1;
  localparam int unsigned AccFlagsReadLsb = 1;
  localparam int unsigned AccFlagsReadWidth = 1;
  localparam int unsigned AccFlagsWriteLsb = 2;
  localparam int unsigned AccFlagsWriteWidth = 1;
  localparam int unsigned AccFlagsSrcNodeLsb = 8;
  localparam int unsigned AccFlagsSrcNodeWidth = 8;
  localparam int unsigned AccFlagsSrcMaskLsb = 16;
  localparam int unsigned AccFlagsSrcMaskWidth = 8;
  localparam int unsigned AccBaseLoBaseLsb = 0;
  localparam int unsigned AccBaseLoBaseWidth = 32;
  localparam int unsigned AccBaseHiBaseLsb = 0;
  localparam int unsigned AccBaseHiBaseWidth = 8;
  localparam int unsigned AccSizeSizeLsb = 0;
  localparam int unsigned AccSizeSizeWidth = 24;
  localparam int unsigned AccCmdCommitLsb = 0;
  localparam int unsigned AccCmdCommitWidth = 1;
  localparam int unsigned AccCmdReadLsb = 1;
  localparam int unsigned AccCmdReadWidth = 1;
  localparam int unsigned AccCmdInjectParityLsb = 2;
  localparam int unsigned AccCmdInjectParityWidth = 1;
  localparam int unsigned AccCmdBusyLsb = 8;
  localparam int unsigned AccCmdBusyWidth = 1;
  localparam int unsigned AccCmdParityErrLsb = 9;
  localparam int unsigned AccCmdParityErrWidth = 1;

  // PORT_CMD
  localparam int unsigned PortCmdDownLsb = 0;
  localparam int unsigned PortCmdDownWidth = 2;
  localparam int unsigned PortCmdUpLsb = 8;
  localparam int unsigned PortCmdUpWidth = 2;

  // Interrupt ring and rendezvous block placement
  localparam int unsigned RingBaseLoBaseLsb = 4;
  localparam int unsigned RingBaseLoBaseWidth = 28;
  localparam int unsigned RingBaseHiBaseLsb = 0;
  localparam int unsigned RingBaseHiBaseWidth = 8;
  localparam int unsigned RingSizeEntriesLsb = 0;
  localparam int unsigned RingSizeEntriesWidth = 16;
  localparam int unsigned RingSizeReset = 'h0000_0040;
  localparam int unsigned RingSizeMin = 2;
  localparam int unsigned RingSizeMax = 'h8000;
  localparam int unsigned RdvBaseLoBaseLsb = 7;
  localparam int unsigned RdvBaseLoBaseWidth = 25;
  localparam int unsigned RdvBaseHiBaseLsb = 0;
  localparam int unsigned RdvBaseHiBaseWidth = 8;

  // First-error capture
  localparam int unsigned FirstErrCodeLsb = 0;
  localparam int unsigned FirstErrCodeWidth = 5;
  localparam int unsigned FirstErrSourceLsb = 8;
  localparam int unsigned FirstErrSourceWidth = 8;
  localparam int unsigned FirstErrMoreLsb = 30;
  localparam int unsigned FirstErrMoreWidth = 1;
  localparam int unsigned FirstErrValidLsb = 31;
  localparam int unsigned FirstErrValidWidth = 1;
  localparam int unsigned FirstErrInfoInfoLsb = 0;
  localparam int unsigned FirstErrInfoInfoWidth = 24;
  localparam int unsigned FirstErrMaskReset = 'h0DFF_F30E;

  // Event counters
  localparam int unsigned EvtIndexIndexLsb = 0;
  localparam int unsigned EvtIndexIndexWidth = 5;
  localparam int unsigned EvtCountCountLsb = 0;
  localparam int unsigned EvtCountCountWidth = 16;
  localparam int unsigned EvtClearAllLsb = 0;
  localparam int unsigned EvtClearAllWidth = 1;

  // Slice-visible register offsets
  localparam int unsigned LocRegHubId = 'h000;
  localparam int unsigned LocRegScratch = 'h008;
  localparam int unsigned LocRegJoin = 'h010;
  localparam int unsigned LocRegRingConsumer = 'h018;
  localparam int unsigned LocRegRingProducer = 'h020;
  localparam int unsigned LocRegRendezvous = 'h100;
  localparam int unsigned LocRendezvousBytes = 'h100;
  localparam int unsigned LocRendezvousWords = 4;

  // HUB_ID
  localparam int unsigned LocHubIdIdLsb = 0;
  localparam int unsigned LocHubIdIdWidth = 32;
  localparam int unsigned LocHubIdNodeLsb = 32;
  localparam int unsigned LocHubIdNodeWidth = 8;
  localparam int unsigned LocHubIdLiveLsb = 48;
  localparam int unsigned LocHubIdLiveWidth = 3;

  // RING_CONSUMER and RING_PRODUCER
  localparam int unsigned LocRingIndexLsb = 0;
  localparam int unsigned LocRingIndexWidth = 16;

  /* verilator lint_on UNUSEDPARAM */

endpackage
