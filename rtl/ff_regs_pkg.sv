// verilator lint_off UNUSEDPARAM
// the layouts also serve the C header check, so some constants have no RTL reader
package ff_regs_pkg;

  localparam int unsigned RegAddrW = 12;
  localparam int unsigned RegDataW = 32;

  typedef logic [RegAddrW-1:0] ff_reg_addr_t;
  typedef logic [RegDataW-1:0] ff_reg_data_t;

  // register offsets
  localparam ff_reg_addr_t IdOffset = 12'h000;
  localparam ff_reg_addr_t BuildOffset = 12'h004;
  localparam ff_reg_addr_t CtrlOffset = 12'h008;
  localparam ff_reg_addr_t StatusOffset = 12'h00C;
  localparam ff_reg_addr_t JobBaseLoOffset = 12'h010;
  localparam ff_reg_addr_t JobBaseHiOffset = 12'h014;
  localparam ff_reg_addr_t JobSizeOffset = 12'h018;
  localparam ff_reg_addr_t JobPiOffset = 12'h01C;
  localparam ff_reg_addr_t JobCiOffset = 12'h020;
  localparam ff_reg_addr_t ResBaseLoOffset = 12'h024;
  localparam ff_reg_addr_t ResBaseHiOffset = 12'h028;
  localparam ff_reg_addr_t ResSizeOffset = 12'h02C;
  localparam ff_reg_addr_t ResPiOffset = 12'h030;
  localparam ff_reg_addr_t ResCiOffset = 12'h034;
  localparam ff_reg_addr_t SoftBaseLoOffset = 12'h038;
  localparam ff_reg_addr_t SoftBaseHiOffset = 12'h03C;
  localparam ff_reg_addr_t IrqStatusOffset = 12'h040;
  localparam ff_reg_addr_t IrqEnableOffset = 12'h044;
  localparam ff_reg_addr_t IrqRawOffset = 12'h048;
  localparam ff_reg_addr_t CntBeatDropOffset = 12'h050;
  localparam ff_reg_addr_t CntSaturationOffset = 12'h054;
  localparam ff_reg_addr_t CntOverrunOffset = 12'h058;
  localparam ff_reg_addr_t CntBusErrorOffset = 12'h05C;
  localparam ff_reg_addr_t CgOverrideOffset = 12'h060;
  localparam ff_reg_addr_t CgStatusOffset = 12'h064;
  localparam ff_reg_addr_t ActiveCyclesOffset = 12'h068;
  localparam ff_reg_addr_t TotalCyclesOffset = 12'h06C;
  localparam ff_reg_addr_t TimebaseLoOffset = 12'h070;
  localparam ff_reg_addr_t TimebaseHiOffset = 12'h074;
  localparam ff_reg_addr_t ThrPssQualityOffset = 12'h080;
  localparam ff_reg_addr_t ThrSssOffset = 12'h084;
  localparam ff_reg_addr_t ThrDmrsOffset = 12'h088;
  localparam ff_reg_addr_t FineSyncOffset = 12'h08C;
  localparam ff_reg_addr_t IngressOffset = 12'h090;
  localparam ff_reg_addr_t SearchCfarOffset = 12'h094;
  localparam ff_reg_addr_t SearchDispatchOffset = 12'h098;
  localparam ff_reg_addr_t SearchDominanceOffset = 12'h09C;
  localparam ff_reg_addr_t SearchMergeOffset = 12'h0A0;
  localparam ff_reg_addr_t SsbTableOffset = 12'h100;

  localparam int unsigned SsbTableStride = 4;
  localparam int unsigned SsbTableLenFull = 64;
  localparam int unsigned SsbTableLenMin = 8;

  // reset values
  localparam ff_reg_data_t IdReset = 32'h4646_4353;
  localparam ff_reg_data_t CtrlReset = 32'h0000_0000;
  localparam ff_reg_data_t StatusReset = 32'h0000_0010;
  localparam ff_reg_data_t JobBaseLoReset = 32'h0000_0000;
  localparam ff_reg_data_t JobBaseHiReset = 32'h0000_0000;
  localparam ff_reg_data_t JobSizeReset = 32'h0000_0002;
  localparam ff_reg_data_t JobPiReset = 32'h0000_0000;
  localparam ff_reg_data_t JobCiReset = 32'h0000_0000;
  localparam ff_reg_data_t ResBaseLoReset = 32'h0000_0000;
  localparam ff_reg_data_t ResBaseHiReset = 32'h0000_0000;
  localparam ff_reg_data_t ResSizeReset = 32'h0000_0002;
  localparam ff_reg_data_t ResPiReset = 32'h0000_0000;
  localparam ff_reg_data_t ResCiReset = 32'h0000_0000;
  localparam ff_reg_data_t SoftBaseLoReset = 32'h0000_0000;
  localparam ff_reg_data_t SoftBaseHiReset = 32'h0000_0000;
  localparam ff_reg_data_t IrqStatusReset = 32'h0000_0000;
  localparam ff_reg_data_t IrqEnableReset = 32'h0000_0000;
  localparam ff_reg_data_t IrqRawReset = 32'h0000_0000;
  localparam ff_reg_data_t CntBeatDropReset = 32'h0000_0000;
  localparam ff_reg_data_t CntSaturationReset = 32'h0000_0000;
  localparam ff_reg_data_t CntOverrunReset = 32'h0000_0000;
  localparam ff_reg_data_t CntBusErrorReset = 32'h0000_0000;
  localparam ff_reg_data_t CgOverrideReset = 32'h0000_0000;
  localparam ff_reg_data_t CgStatusReset = 32'h0000_0000;
  localparam ff_reg_data_t ActiveCyclesReset = 32'h0000_0000;
  localparam ff_reg_data_t TotalCyclesReset = 32'h0000_0000;
  localparam ff_reg_data_t TimebaseLoReset = 32'h0000_0000;
  localparam ff_reg_data_t TimebaseHiReset = 32'h0000_0000;
  localparam ff_reg_data_t ThrPssQualityReset = 32'h0000_0800;
  localparam ff_reg_data_t ThrSssReset = 32'h0000_0800;
  localparam ff_reg_data_t ThrDmrsReset = 32'h0000_0700;
  localparam ff_reg_data_t FineSyncReset = 32'h0004_1080;
  localparam ff_reg_data_t IngressReset = 32'h0000_0001;
  localparam ff_reg_data_t SearchCfarReset = 32'h0000_0C00;
  localparam ff_reg_data_t SearchDispatchReset = 32'h0000_1000;
  localparam ff_reg_data_t SearchDominanceReset = 32'h0000_0008;
  localparam ff_reg_data_t SearchMergeReset = 32'h0000_000F;
  localparam ff_reg_data_t SsbTableReset = 32'h0000_0000;

  // register fields
  localparam int unsigned IdValueShift = 0;
  localparam int unsigned IdValueWidth = 32;

  localparam int unsigned BuildRx2Shift = 0;
  localparam int unsigned BuildRx2Width = 1;
  localparam int unsigned BuildFr2Shift = 1;
  localparam int unsigned BuildFr2Width = 1;
  localparam int unsigned BuildTrackShift = 2;
  localparam int unsigned BuildTrackWidth = 1;
  localparam int unsigned BuildTableLenShift = 8;
  localparam int unsigned BuildTableLenWidth = 8;
  localparam int unsigned BuildMinorShift = 16;
  localparam int unsigned BuildMinorWidth = 8;
  localparam int unsigned BuildMinorValue = 0;
  localparam int unsigned BuildMajorShift = 24;
  localparam int unsigned BuildMajorWidth = 8;
  localparam int unsigned BuildMajorValue = 1;

  localparam int unsigned CtrlEnableShift = 0;
  localparam int unsigned CtrlEnableWidth = 1;
  localparam int unsigned CtrlAbortShift = 1;
  localparam int unsigned CtrlAbortWidth = 1;

  localparam int unsigned StatusActiveShift = 0;
  localparam int unsigned StatusActiveWidth = 1;
  localparam int unsigned StatusPrefetchedShift = 1;
  localparam int unsigned StatusPrefetchedWidth = 1;
  localparam int unsigned StatusFatalShift = 2;
  localparam int unsigned StatusFatalWidth = 1;
  localparam int unsigned StatusResultWaitShift = 3;
  localparam int unsigned StatusResultWaitWidth = 1;
  localparam int unsigned StatusIdleShift = 4;
  localparam int unsigned StatusIdleWidth = 1;
  localparam int unsigned StatusJobIdShift = 16;
  localparam int unsigned StatusJobIdWidth = 16;

  localparam int unsigned JobBaseLoAddrShift = 7;
  localparam int unsigned JobBaseLoAddrWidth = 25;
  localparam int unsigned JobBaseHiAddrShift = 0;
  localparam int unsigned JobBaseHiAddrWidth = 8;
  localparam int unsigned JobSizeEntriesShift = 0;
  localparam int unsigned JobSizeEntriesWidth = 13;
  localparam int unsigned JobPiIndexShift = 0;
  localparam int unsigned JobPiIndexWidth = 12;
  localparam int unsigned JobCiIndexShift = 0;
  localparam int unsigned JobCiIndexWidth = 12;

  localparam int unsigned ResBaseLoAddrShift = 6;
  localparam int unsigned ResBaseLoAddrWidth = 26;
  localparam int unsigned ResBaseHiAddrShift = 0;
  localparam int unsigned ResBaseHiAddrWidth = 8;
  localparam int unsigned ResSizeEntriesShift = 0;
  localparam int unsigned ResSizeEntriesWidth = 13;
  localparam int unsigned ResPiIndexShift = 0;
  localparam int unsigned ResPiIndexWidth = 12;
  localparam int unsigned ResCiIndexShift = 0;
  localparam int unsigned ResCiIndexWidth = 12;

  localparam int unsigned SoftBaseLoAddrShift = 10;
  localparam int unsigned SoftBaseLoAddrWidth = 22;
  localparam int unsigned SoftBaseHiAddrShift = 0;
  localparam int unsigned SoftBaseHiAddrWidth = 8;

  localparam int unsigned RingSizeMin = 2;
  localparam int unsigned RingSizeMax = 4096;

  // interrupt causes, the same bit in IRQ_STATUS, IRQ_ENABLE and IRQ_RAW
  localparam int unsigned IrqJobDoneShift = 0;
  localparam int unsigned IrqJobDoneWidth = 1;
  localparam int unsigned IrqCellShift = 1;
  localparam int unsigned IrqCellWidth = 1;
  localparam int unsigned IrqResultFullShift = 2;
  localparam int unsigned IrqResultFullWidth = 1;
  localparam int unsigned IrqJobEmptyShift = 3;
  localparam int unsigned IrqJobEmptyWidth = 1;
  localparam int unsigned IrqBeatDropShift = 4;
  localparam int unsigned IrqBeatDropWidth = 1;
  localparam int unsigned IrqOverrunShift = 5;
  localparam int unsigned IrqOverrunWidth = 1;
  localparam int unsigned IrqBusErrorShift = 6;
  localparam int unsigned IrqBusErrorWidth = 1;
  localparam int unsigned IrqFatalShift = 7;
  localparam int unsigned IrqFatalWidth = 1;
  localparam int unsigned IrqSaturationShift = 8;
  localparam int unsigned IrqSaturationWidth = 1;
  localparam int unsigned IrqJobRejectedShift = 9;
  localparam int unsigned IrqJobRejectedWidth = 1;
  localparam int unsigned IrqCauses = 10;
  localparam ff_reg_data_t IrqRawMask = 32'h0000_008C;

  localparam int unsigned CgOverrideEnablesShift = 0;
  localparam int unsigned CgOverrideEnablesWidth = 10;
  localparam int unsigned CgStatusEnablesShift = 0;
  localparam int unsigned CgStatusEnablesWidth = 10;

  localparam int unsigned TimebaseHiBitsShift = 0;
  localparam int unsigned TimebaseHiBitsWidth = 16;

  localparam int unsigned ThrPssQualityMinShift = 0;
  localparam int unsigned ThrPssQualityMinWidth = 16;
  localparam int unsigned ThrSssMinShift = 0;
  localparam int unsigned ThrSssMinWidth = 16;
  localparam int unsigned ThrDmrsMinShift = 0;
  localparam int unsigned ThrDmrsMinWidth = 16;

  localparam int unsigned FineSyncPeakFractionShift = 0;
  localparam int unsigned FineSyncPeakFractionWidth = 8;
  localparam int unsigned FineSyncHalfRangeShift = 8;
  localparam int unsigned FineSyncHalfRangeWidth = 6;
  localparam int unsigned FineSyncFftAdvanceShift = 16;
  localparam int unsigned FineSyncFftAdvanceWidth = 5;

  localparam int unsigned IngressHeadroomShift = 0;
  localparam int unsigned IngressHeadroomWidth = 3;

  localparam int unsigned SearchCfarThresholdShift = 0;
  localparam int unsigned SearchCfarThresholdWidth = 16;
  localparam int unsigned SearchDispatchThresholdShift = 0;
  localparam int unsigned SearchDispatchThresholdWidth = 16;
  localparam int unsigned SearchDominanceRatioShift = 0;
  localparam int unsigned SearchDominanceRatioWidth = 8;
  localparam int unsigned SearchMergeToleranceShift = 0;
  localparam int unsigned SearchMergeToleranceWidth = 8;

  localparam int unsigned SsbTableStartShift = 0;
  localparam int unsigned SsbTableStartWidth = 20;

  // job descriptor layout, 32-bit words
  localparam int unsigned DescWords = ff_pkg::DescriptorWords;
  localparam int unsigned DescBytes = ff_pkg::DescriptorBytes;

  localparam int unsigned DescJobTypeWord = 0;
  localparam int unsigned DescJobTypeShift = 0;
  localparam int unsigned DescJobTypeWidth = 4;
  localparam int unsigned DescJobIdWord = 0;
  localparam int unsigned DescJobIdShift = 16;
  localparam int unsigned DescJobIdWidth = 16;
  localparam int unsigned DescScsWord = 1;
  localparam int unsigned DescScsShift = 0;
  localparam int unsigned DescScsWidth = 3;
  localparam int unsigned DescDecStagesWord = 1;
  localparam int unsigned DescDecStagesShift = 4;
  localparam int unsigned DescDecStagesWidth = 3;
  localparam int unsigned DescLmaxWord = 1;
  localparam int unsigned DescLmaxShift = 8;
  localparam int unsigned DescLmaxWidth = 2;
  localparam int unsigned DescPeriodWord = 1;
  localparam int unsigned DescPeriodShift = 10;
  localparam int unsigned DescPeriodWidth = 3;
  localparam int unsigned DescRetryWord = 1;
  localparam int unsigned DescRetryShift = 16;
  localparam int unsigned DescRetryWidth = 4;
  localparam int unsigned DescNumPeriodsWord = 1;
  localparam int unsigned DescNumPeriodsShift = 24;
  localparam int unsigned DescNumPeriodsWidth = 8;
  localparam int unsigned DescNcoStepWord = 2;
  localparam int unsigned DescNcoStepShift = 0;
  localparam int unsigned DescNcoStepWidth = 32;
  localparam int unsigned DescSymbolPhaseWord = 3;
  localparam int unsigned DescSymbolPhaseShift = 0;
  localparam int unsigned DescSymbolPhaseWidth = 16;
  localparam int unsigned DescExpFloorWord = 3;
  localparam int unsigned DescExpFloorShift = 16;
  localparam int unsigned DescExpFloorWidth = 4;
  localparam int unsigned DescCellsWantedWord = 3;
  localparam int unsigned DescCellsWantedShift = 24;
  localparam int unsigned DescCellsWantedWidth = 8;
  localparam int unsigned DescCellsWantedMin = 1;
  localparam int unsigned DescCellsWantedMax = 32;
  localparam int unsigned DescStartLoWord = 4;
  localparam int unsigned DescStartLoShift = 0;
  localparam int unsigned DescStartLoWidth = 32;
  localparam int unsigned DescStartHiWord = 5;
  localparam int unsigned DescStartHiShift = 0;
  localparam int unsigned DescStartHiWidth = 16;

  // tracking job, cell c at word offset DescCellStride * c
  localparam int unsigned DescNumCellsWord = 6;
  localparam int unsigned DescNumCellsShift = 0;
  localparam int unsigned DescNumCellsWidth = 4;
  localparam int unsigned DescCellStride = 3;
  localparam int unsigned DescCellNidWord = 8;
  localparam int unsigned DescCellNidShift = 0;
  localparam int unsigned DescCellNidWidth = 10;
  localparam int unsigned DescCellSsbIndexWord = 8;
  localparam int unsigned DescCellSsbIndexShift = 16;
  localparam int unsigned DescCellSsbIndexWidth = 6;
  localparam int unsigned DescCellHalfFrameLoWord = 9;
  localparam int unsigned DescCellHalfFrameLoShift = 0;
  localparam int unsigned DescCellHalfFrameLoWidth = 32;
  localparam int unsigned DescCellHalfFrameHiWord = 10;
  localparam int unsigned DescCellHalfFrameHiShift = 0;
  localparam int unsigned DescCellHalfFrameHiWidth = 16;
  localparam int unsigned DescCellCfoWord = 10;
  localparam int unsigned DescCellCfoShift = 16;
  localparam int unsigned DescCellCfoWidth = 16;

  // initial job
  localparam int unsigned DescRasterCountWord = 6;
  localparam int unsigned DescRasterCountShift = 0;
  localparam int unsigned DescRasterCountWidth = 16;
  localparam int unsigned DescRasterNcoStepWord = 7;
  localparam int unsigned DescRasterNcoStepShift = 0;
  localparam int unsigned DescRasterNcoStepWidth = 32;
  localparam int unsigned DescRasterPhaseStepWord = 8;
  localparam int unsigned DescRasterPhaseStepShift = 0;
  localparam int unsigned DescRasterPhaseStepWidth = 16;

  // neighbour job
  localparam int unsigned DescWindowOffsetWord = 6;
  localparam int unsigned DescWindowOffsetShift = 0;
  localparam int unsigned DescWindowOffsetWidth = 24;
  localparam int unsigned DescWindowLengthWord = 7;
  localparam int unsigned DescWindowLengthShift = 0;
  localparam int unsigned DescWindowLengthWidth = 24;

  // descriptor codes
  localparam int unsigned JobTypeInitial = 32'(ff_pkg::JobInitial);
  localparam int unsigned JobTypeNeighbour = 32'(ff_pkg::JobNeighbour);
  localparam int unsigned JobTypeTracking = 32'(ff_pkg::JobTracking);
  localparam int unsigned DescScs15 = 32'(ff_pkg::Scs15);
  localparam int unsigned DescScs30 = 32'(ff_pkg::Scs30);
  localparam int unsigned DescScs120 = 32'(ff_pkg::Scs120);
  localparam int unsigned DescScs240 = 32'(ff_pkg::Scs240);
  localparam int unsigned DescLmax4 = 32'(ff_pkg::Lmax4);
  localparam int unsigned DescLmax8 = 32'(ff_pkg::Lmax8);
  localparam int unsigned DescLmax64 = 32'(ff_pkg::Lmax64);

  // result records, 32-bit words
  localparam int unsigned ResultRecordWords = ff_pkg::RecordWords;
  localparam int unsigned ResultRecordBytes = ff_pkg::RecordBytes;
  localparam int unsigned SoftSlotStride = ff_pkg::SoftSlotBytes;
  localparam int unsigned SoftBytes = ff_pkg::PbchSoftBits;
  localparam int unsigned RecordTypeWord = 0;
  localparam int unsigned RecordTypeShift = 0;
  localparam int unsigned RecordTypeWidth = 4;
  localparam int unsigned RecordTypeCell = 32'(ff_pkg::RecordCell);
  localparam int unsigned RecordTypeCompletion = 32'(ff_pkg::RecordCompletion);

  // cell record
  localparam int unsigned CellJobIdWord = 0;
  localparam int unsigned CellJobIdShift = 16;
  localparam int unsigned CellJobIdWidth = 16;
  localparam int unsigned CellNidWord = 1;
  localparam int unsigned CellNidShift = 0;
  localparam int unsigned CellNidWidth = 10;
  localparam int unsigned CellSsbIndexWord = 1;
  localparam int unsigned CellSsbIndexShift = 10;
  localparam int unsigned CellSsbIndexWidth = 6;
  localparam int unsigned CellIndexFullWord = 1;
  localparam int unsigned CellIndexFullShift = 16;
  localparam int unsigned CellIndexFullWidth = 1;
  localparam int unsigned CellHalfFrameWord = 1;
  localparam int unsigned CellHalfFrameShift = 17;
  localparam int unsigned CellHalfFrameWidth = 1;
  localparam int unsigned CellIssbWord = 1;
  localparam int unsigned CellIssbShift = 18;
  localparam int unsigned CellIssbWidth = 3;
  localparam int unsigned CellSlotWord = 1;
  localparam int unsigned CellSlotShift = 21;
  localparam int unsigned CellSlotWidth = 3;
  localparam int unsigned CellMeasCountWord = 1;
  localparam int unsigned CellMeasCountShift = 24;
  localparam int unsigned CellMeasCountWidth = 8;
  localparam int unsigned CellTimingLoWord = 2;
  localparam int unsigned CellTimingLoShift = 0;
  localparam int unsigned CellTimingLoWidth = 32;
  localparam int unsigned CellTimingHiWord = 3;
  localparam int unsigned CellTimingHiShift = 0;
  localparam int unsigned CellTimingHiWidth = 16;
  localparam int unsigned CellCfoWord = 4;
  localparam int unsigned CellCfoShift = 0;
  localparam int unsigned CellCfoWidth = 32;
  localparam int unsigned CellRsrpWord = 5;
  localparam int unsigned CellRsrpShift = 0;
  localparam int unsigned CellRsrpWidth = 16;
  localparam int unsigned CellRssiWord = 5;
  localparam int unsigned CellRssiShift = 16;
  localparam int unsigned CellRssiWidth = 16;
  localparam int unsigned CellSinrWord = 6;
  localparam int unsigned CellSinrShift = 0;
  localparam int unsigned CellSinrWidth = 16;
  localparam int unsigned CellPssQualityWord = 7;
  localparam int unsigned CellPssQualityShift = 0;
  localparam int unsigned CellPssQualityWidth = 16;
  localparam int unsigned CellSssMetricWord = 7;
  localparam int unsigned CellSssMetricShift = 16;
  localparam int unsigned CellSssMetricWidth = 16;
  localparam int unsigned CellDmrsMetricWord = 8;
  localparam int unsigned CellDmrsMetricShift = 0;
  localparam int unsigned CellDmrsMetricWidth = 16;
  localparam int unsigned CellPssMetricWord = 8;
  localparam int unsigned CellPssMetricShift = 16;
  localparam int unsigned CellPssMetricWidth = 16;
  localparam int unsigned CellResultIndexWord = 9;
  localparam int unsigned CellResultIndexShift = 0;
  localparam int unsigned CellResultIndexWidth = 12;
  localparam int unsigned CellRasterPointWord = 9;
  localparam int unsigned CellRasterPointShift = 16;
  localparam int unsigned CellRasterPointWidth = 16;
  localparam int unsigned CellSecondNid1Word = 10;
  localparam int unsigned CellSecondNid1Shift = 0;
  localparam int unsigned CellSecondNid1Width = 9;
  localparam int unsigned CellSecondValidWord = 10;
  localparam int unsigned CellSecondValidShift = 9;
  localparam int unsigned CellSecondValidWidth = 1;
  localparam int unsigned CellSecondMetricWord = 10;
  localparam int unsigned CellSecondMetricShift = 16;
  localparam int unsigned CellSecondMetricWidth = 16;

  // completion record
  localparam int unsigned CmplStatusWord = 0;
  localparam int unsigned CmplStatusShift = 4;
  localparam int unsigned CmplStatusWidth = 4;
  localparam int unsigned CmplJobIdWord = 0;
  localparam int unsigned CmplJobIdShift = 16;
  localparam int unsigned CmplJobIdWidth = 16;
  localparam int unsigned CmplCreatedWord = 1;
  localparam int unsigned CmplCreatedShift = 0;
  localparam int unsigned CmplCreatedWidth = 16;
  localparam int unsigned CmplReportedWord = 1;
  localparam int unsigned CmplReportedShift = 16;
  localparam int unsigned CmplReportedWidth = 16;
  localparam int unsigned CmplFailedWord = 2;
  localparam int unsigned CmplFailedShift = 0;
  localparam int unsigned CmplFailedWidth = 16;
  localparam int unsigned CmplDuplicateWord = 2;
  localparam int unsigned CmplDuplicateShift = 16;
  localparam int unsigned CmplDuplicateWidth = 16;
  localparam int unsigned CmplDroppedWord = 3;
  localparam int unsigned CmplDroppedShift = 0;
  localparam int unsigned CmplDroppedWidth = 16;
  localparam int unsigned CmplAbortedWord = 3;
  localparam int unsigned CmplAbortedShift = 16;
  localparam int unsigned CmplAbortedWidth = 16;
  localparam int unsigned CmplRetiredWord = 4;
  localparam int unsigned CmplRetiredShift = 0;
  localparam int unsigned CmplRetiredWidth = 16;
  localparam int unsigned CmplSkippedWord = 4;
  localparam int unsigned CmplSkippedShift = 16;
  localparam int unsigned CmplSkippedWidth = 16;
  localparam int unsigned CmplEndTimeLoWord = 5;
  localparam int unsigned CmplEndTimeLoShift = 0;
  localparam int unsigned CmplEndTimeLoWidth = 32;
  localparam int unsigned CmplEndTimeHiWord = 6;
  localparam int unsigned CmplEndTimeHiShift = 0;
  localparam int unsigned CmplEndTimeHiWidth = 16;
  localparam int unsigned CmplJobIndexWord = 7;
  localparam int unsigned CmplJobIndexShift = 0;
  localparam int unsigned CmplJobIndexWidth = 12;

  // completion status codes
  localparam int unsigned CmplStatusDone = 32'(ff_pkg::JobOk);
  localparam int unsigned CmplStatusAborted = 32'(ff_pkg::JobAborted);
  localparam int unsigned CmplStatusMalformed = 32'(ff_pkg::JobMalformed);
  localparam int unsigned CmplStatusUnsupported = 32'(ff_pkg::JobUnsupported);
  localparam int unsigned CmplStatusBusError = 32'(ff_pkg::JobBusError);

endpackage
// verilator lint_on UNUSEDPARAM
