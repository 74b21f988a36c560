// =============================================================================
// sch_tb_regs_pkg.sv : register map of the interface datasheet
// =============================================================================

package sch_tb_regs_pkg;

  // ---------------------------------------------------------------------------
  // Offsets
  // ---------------------------------------------------------------------------
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegBuild = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegFrameSize = 12'h010;
  localparam logic [11:0] RegSliceSize = 12'h014;
  localparam logic [11:0] RegFormat = 12'h018;
  localparam logic [11:0] RegFmBase = 12'h01C;
  localparam logic [11:0] RegWinCol = 12'h020;
  localparam logic [11:0] RegWinRow = 12'h024;
  localparam logic [11:0] RegIrqStatus = 12'h028;
  localparam logic [11:0] RegIrqEnable = 12'h02C;
  localparam logic [11:0] RegEncFrames = 12'h030;
  localparam logic [11:0] RegDecFrames = 12'h034;
  localparam logic [11:0] RegAxiErrors = 12'h038;
  localparam logic [11:0] RegQpTable = 12'h040;
  localparam logic [11:0] RegLambda = 12'h080;

  localparam int QpTableEntries = 16;
  localparam int LambdaEntries = 20;
  localparam logic [11:0] RegLast = RegLambda + 12'(4 * (LambdaEntries - 1));

  // ---------------------------------------------------------------------------
  // Fields
  // ---------------------------------------------------------------------------
  localparam int CtrlEncEn = 0;
  localparam int CtrlDecEn = 1;
  localparam int CtrlPartial = 2;
  localparam int CtrlCommit = 3;

  localparam int StatusEncBusy = 0;
  localparam int StatusDecBusy = 1;
  localparam int StatusCfgOk = 2;
  localparam int StatusFmtHold = 3;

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
  localparam int IrqEvents = 13;
  localparam logic [31:0] IrqAll = 32'h0000_1FFF;

  localparam logic [31:0] IdValue = 32'h5343_4642;
  localparam logic [15:0] Version = 16'h0100;
  localparam int SlicesPerRowLimit = 30;

  // ---------------------------------------------------------------------------
  // Configuration of one frame
  // ---------------------------------------------------------------------------
  typedef struct {
    int          frame_w;
    int          frame_h;
    int          slice_w;
    int          slice_h;
    bit          depth10;
    int          bpp;
    int          qp_init;
    logic [31:0] fm_base;
    bit          partial;
    int          col0;
    int          col1;
    int          row0;
    int          row1;
  } tb_cfg_t;

  function automatic tb_cfg_t cfg_reset();
    tb_cfg_t cfg;
    cfg.frame_w = 1920;
    cfg.frame_h = 1080;
    cfg.slice_w = 480;
    cfg.slice_h = 108;
    cfg.depth10 = 1'b0;
    cfg.bpp = 8;
    cfg.qp_init = 4;
    cfg.fm_base = '0;
    cfg.partial = 1'b0;
    cfg.col0 = 0;
    cfg.col1 = 0;
    cfg.row0 = 0;
    cfg.row1 = 0;
    return cfg;
  endfunction

  function automatic tb_cfg_t cfg_make(int frame_w, int frame_h, int slice_w, int slice_h,
                                       bit depth10, int bpp, logic [31:0] fm_base);
    tb_cfg_t cfg;
    cfg = cfg_reset();
    cfg.frame_w = frame_w;
    cfg.frame_h = frame_h;
    cfg.slice_w = slice_w;
    cfg.slice_h = slice_h;
    cfg.depth10 = depth10;
    cfg.bpp = bpp;
    cfg.fm_base = fm_base;
    return cfg;
  endfunction

  function automatic logic [31:0] frame_size_word(tb_cfg_t cfg);
    return {4'h0, 12'(cfg.frame_h), 4'h0, 12'(cfg.frame_w)};
  endfunction

  function automatic logic [31:0] slice_size_word(tb_cfg_t cfg);
    return {4'h0, 12'(cfg.slice_h), 4'h0, 12'(cfg.slice_w)};
  endfunction

  function automatic logic [31:0] format_word(tb_cfg_t cfg);
    return {19'h0, 5'(cfg.qp_init), 4'(cfg.bpp), 3'h0, cfg.depth10};
  endfunction

  function automatic logic [31:0] win_col_word(tb_cfg_t cfg);
    return {11'h0, 5'(cfg.col1), 11'h0, 5'(cfg.col0)};
  endfunction

  function automatic logic [31:0] win_row_word(tb_cfg_t cfg);
    return {5'h0, 11'(cfg.row1), 5'h0, 11'(cfg.row0)};
  endfunction

  // ---------------------------------------------------------------------------
  // Reset values and writable fields
  // ---------------------------------------------------------------------------
  function automatic bit reg_mapped(logic [11:0] address);
    logic [11:0] word;
    word = {address[11:2], 2'b00};
    if (word <= RegAxiErrors) return 1'b1;
    return word >= RegQpTable && word <= RegLast;
  endfunction

  function automatic logic [31:0] reg_reset(logic [11:0] address, bit has_10bit, bit has_bp);
    int index;
    logic signed [15:0] threshold;
    case (address)
      RegId: return IdValue;
      RegBuild: return {Version, 8'(SlicesPerRowLimit), 6'h0, has_bp, has_10bit};
      RegStatus: return 32'h0000_0004;
      RegFrameSize: return 32'h0438_0780;
      RegSliceSize: return 32'h006C_01E0;
      RegFormat: return 32'h0000_0480;
      default: ;
    endcase
    if (address >= RegQpTable && address < RegLambda) begin
      index = int'(address - RegQpTable) / 4;
      threshold = 16'(1200 * index - 12000);
      return {11'h0, 5'(index < 3 ? 0 : index - 3), threshold};
    end
    if (address >= RegLambda && address <= RegLast) begin
      index = int'(address - RegLambda) / 4;
      return 32'(5) << index;
    end
    return '0;
  endfunction

  // Bits a write sets and reads back
  function automatic logic [31:0] reg_rw_mask(logic [11:0] address);
    case (address)
      RegCtrl: return 32'h0000_0007;
      RegFrameSize, RegSliceSize: return 32'h0FFF_0FFF;
      RegFormat: return 32'h0000_1FF1;
      RegFmBase: return 32'hFFFF_FFF0;
      RegWinCol: return 32'h001F_001F;
      RegWinRow: return 32'h07FF_07FF;
      RegIrqEnable: return IrqAll;
      default: ;
    endcase
    if (address >= RegQpTable && address < RegLambda) return 32'h001F_FFFF;
    if (address >= RegLambda && address <= RegLast) return 32'h00FF_FFFF;
    return '0;
  endfunction

endpackage
