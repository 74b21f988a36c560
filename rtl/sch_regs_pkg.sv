// =============================================================================
// sch_regs_pkg.sv : register map, fields and reset values
// =============================================================================

package sch_regs_pkg;

  import sch_pkg::*;

  // ---------------------------------------------------------------------------
  // Word offsets (byte offset / 4)
  // ---------------------------------------------------------------------------
  localparam int RegWordW = 10;

  localparam logic [RegWordW-1:0] WordId = 10'h000;
  localparam logic [RegWordW-1:0] WordBuild = 10'h001;
  localparam logic [RegWordW-1:0] WordCtrl = 10'h002;
  localparam logic [RegWordW-1:0] WordStatus = 10'h003;
  localparam logic [RegWordW-1:0] WordFrameSize = 10'h004;
  localparam logic [RegWordW-1:0] WordSliceSize = 10'h005;
  localparam logic [RegWordW-1:0] WordFormat = 10'h006;
  localparam logic [RegWordW-1:0] WordFmBase = 10'h007;
  localparam logic [RegWordW-1:0] WordWinCol = 10'h008;
  localparam logic [RegWordW-1:0] WordWinRow = 10'h009;
  localparam logic [RegWordW-1:0] WordIrqStatus = 10'h00A;
  localparam logic [RegWordW-1:0] WordIrqEnable = 10'h00B;
  localparam logic [RegWordW-1:0] WordEncFrames = 10'h00C;
  localparam logic [RegWordW-1:0] WordDecFrames = 10'h00D;
  localparam logic [RegWordW-1:0] WordAxiErrors = 10'h00E;
  localparam logic [RegWordW-1:0] WordQpTable = 10'h010;
  localparam logic [RegWordW-1:0] WordLambda = 10'h020;

  // ---------------------------------------------------------------------------
  // Writable bits
  // ---------------------------------------------------------------------------
  localparam logic [31:0] MaskCtrl = 32'h0000_0007;
  localparam logic [31:0] MaskSize = 32'h0FFF_0FFF;
  localparam logic [31:0] MaskFormat = 32'h0000_1FF1;
  localparam logic [31:0] MaskFmBase = 32'hFFFF_FFF0;
  localparam logic [31:0] MaskWinCol = 32'h001F_001F;
  localparam logic [31:0] MaskWinRow = 32'h07FF_07FF;
  localparam logic [31:0] MaskQpTable = 32'h001F_FFFF;
  localparam logic [31:0] MaskLambda = 32'h00FF_FFFF;
  localparam logic [31:0] MaskIrq = 32'h0000_1FFF;

  // ---------------------------------------------------------------------------
  // Control and status bits
  // ---------------------------------------------------------------------------
  localparam int CtrlEncEn = 0;
  localparam int CtrlDecEn = 1;
  localparam int CtrlPartial = 2;
  localparam int CtrlCommit = 3;

  localparam int StatusEncBusy = 0;
  localparam int StatusDecBusy = 1;
  localparam int StatusCfgOk = 2;
  localparam int StatusFmtHold = 3;

  // ---------------------------------------------------------------------------
  // Interrupt events
  // ---------------------------------------------------------------------------
  localparam int IrqEvents = 13;

  localparam int IrqEncDone = 0;
  localparam int IrqDecDone = 1;
  localparam int IrqInDrop = 2;
  localparam int IrqLineShort = 3;
  localparam int IrqLineLong = 4;
  localparam int IrqSofEarly = 5;
  localparam int IrqCfgRefused = 6;
  localparam int IrqPartialRefused = 7;
  localparam int IrqAxiWrErr = 8;
  localparam int IrqAxiRdErr = 9;
  localparam int IrqParseOverrun = 10;
  localparam int IrqDecWait = 11;
  localparam int IrqBpUnsupported = 12;

  // ---------------------------------------------------------------------------
  // Identification
  // ---------------------------------------------------------------------------
  localparam logic [31:0] IdValue = 32'h5343_4642;
  localparam logic [15:0] BuildVersion = 16'h0100;

  // ---------------------------------------------------------------------------
  // Reset configuration
  // ---------------------------------------------------------------------------
  localparam logic [31:0] ResetFrameSize = 32'h0438_0780;
  localparam logic [31:0] ResetSliceSize = 32'h006C_01E0;
  localparam logic [31:0] ResetFormat = 32'h0000_0480;

  localparam int ResetFrameW = int'(ResetFrameSize[11:0]);
  localparam int ResetSliceW = int'(ResetSliceSize[11:0]);
  localparam int ResetSliceH = int'(ResetSliceSize[27:16]);
  localparam int ResetBpp = int'(ResetFormat[7:4]);
  localparam int ResetSpr = (ResetFrameW + ResetSliceW - 1) / ResetSliceW;
  localparam int ResetLastW = ResetFrameW - (ResetSpr - 1) * ResetSliceW;
  localparam int ResetBudget = ResetSliceW * ResetSliceH * ResetBpp;
  localparam int ResetSliceBeats = (ResetBudget + 127) / 128;

  function automatic logic [31:0] reset_qp_table(int entry);
    return {11'b0, QpW'(entry < 3 ? 0 : entry - 3), ThW'(1200 * entry - 12000)};
  endfunction

  function automatic logic [31:0] reset_lambda(int entry);
    return 32'(5) << entry;
  endfunction

  function automatic sch_fmt_t reset_fmt();
    sch_fmt_t fmt;
    fmt.frame_w     = ResetFrameSize[DimW-1:0];
    fmt.frame_h     = ResetFrameSize[16+:DimW];
    fmt.slice_w     = ResetSliceSize[DimW-1:0];
    fmt.slice_h     = ResetSliceSize[16+:DimW];
    fmt.depth10     = ResetFormat[0];
    fmt.bpp         = ResetFormat[7:4];
    fmt.qp_init     = ResetFormat[8+:QpW];
    fmt.fm_base     = '0;
    fmt.spr         = SliceColW'(ResetSpr);
    fmt.last_w      = DimW'(ResetLastW);
    fmt.budget      = BudgetW'(ResetBudget);
    fmt.slice_beats = BeatOffW'(ResetSliceBeats);
    fmt.reserve_f   = 8'(reserve_forced(rate_index(ResetFormat[0], ResetFormat[7:4])));
    fmt.reserve_t   = 10'(reserve_tail(ResetFormat[0]));
    return fmt;
  endfunction

  function automatic sch_qpt_t [QpTableEntries-1:0] reset_qpt();
    sch_qpt_t [QpTableEntries-1:0] table_value;
    for (int entry = 0; entry < QpTableEntries; entry++) begin
      table_value[entry].th = ThW'(1200 * entry - 12000);
      table_value[entry].qp = QpW'(entry < 3 ? 0 : entry - 3);
    end
    return table_value;
  endfunction

endpackage
