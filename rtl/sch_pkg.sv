// =============================================================================
// sch_pkg.sv : shared widths, types and arithmetic
// =============================================================================

package sch_pkg;

  // ---------------------------------------------------------------------------
  // Stream and pixel widths
  // ---------------------------------------------------------------------------
  localparam int PixelsPerBeat = 4;
  localparam int RgbW = 30;
  localparam int SampleW = 10;
  localparam int BeatW = PixelsPerBeat * RgbW;
  localparam int TuserW = 2;
  localparam int TuserSof = 0;
  localparam int TuserEol = 1;

  localparam int YW = 10;
  localparam int CW = 11;
  localparam int YccW = YW + 2 * CW;

  // ---------------------------------------------------------------------------
  // Geometry limits
  // ---------------------------------------------------------------------------
  localparam int BlockW = 8;
  localparam int BlockPixels = 16;
  localparam int MaxFrameW = 1920;
  localparam int MaxFrameH = 2160;
  localparam int MaxSlicesPerRow = 30;
  localparam int MaxBlockCols = MaxFrameW / BlockW;

  localparam int DimW = 12;
  localparam int SliceColW = 5;
  localparam int SliceIdxW = 15;
  localparam int SliceRowW = 11;
  localparam int BlockColW = 8;
  localparam int BlockRowW = 11;
  localparam int BlockNumW = 18;
  localparam int BudgetW = 26;
  localparam int BeatOffW = 19;

  // ---------------------------------------------------------------------------
  // Format constants
  // ---------------------------------------------------------------------------
  localparam int WordW = 48;
  localparam int QpW = 5;
  localparam int QpMax8 = 15;
  localparam int QpMax10 = 19;
  localparam int LambdaW = 24;
  localparam int LambdaEntries = 20;
  localparam int QpTableEntries = 16;
  localparam int ThW = 16;
  localparam int KW = 4;
  localparam int QCap = 8;
  localparam int ValW = 14;
  localparam int HdrMaxBits = 20;
  localparam int GroupMaxBits = 88;
  localparam int HdrLenW = 5;
  localparam int GroupLenW = 7;
  localparam int CostW = 11;
  localparam int DistW = 32;

  // distortion weights of Y, Co and Cg
  localparam int DistWeightY = 12;
  localparam int DistWeightCo = 2;
  localparam int DistWeightCg = 3;

  typedef enum logic [2:0] {
    ModeXform = 3'd0,
    ModeDpcm  = 3'd1,
    ModeBp    = 3'd2,
    ModeMid   = 3'd3,
    ModeTwo   = 3'd4
  } sch_mode_e;

  localparam int NumModes = 5;

  typedef enum logic [1:0] {
    SubH  = 2'd0,
    SubY  = 2'd1,
    SubCo = 2'd2,
    SubCg = 2'd3
  } sch_sub_e;

  typedef enum logic [1:0] {
    WrData     = 2'd0,
    WrZero     = 2'd1,
    WrRowEnd   = 2'd2,
    WrFrameEnd = 2'd3
  } sch_wr_cmd_e;

  typedef enum logic {
    RdData   = 1'b0,
    RdRowEnd = 1'b1
  } sch_rd_cmd_e;

  localparam int MemDataW = 128;
  localparam int MemStrbW = MemDataW / 8;
  localparam int BurstLenW = 4;
  localparam int WrSlotW = 6;
  localparam int RdTagW = 5;

  // ---------------------------------------------------------------------------
  // Samples
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [CW-1:0] cg;
    logic signed [CW-1:0] co;
    logic [YW-1:0]        y;
  } sch_ycc_t;

  typedef struct packed {
    logic [SampleW-1:0] b;
    logic [SampleW-1:0] g;
    logic [SampleW-1:0] r;
  } sch_rgb_t;

  typedef sch_ycc_t [BlockPixels-1:0] sch_blk_t;

  // ---------------------------------------------------------------------------
  // Block position and flags
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SliceIdxW-1:0] slice;
    logic [SliceColW-1:0] slice_col;
    logic [SliceRowW-1:0] slice_row;
    logic [BlockColW-1:0] col;
    logic [BlockColW-1:0] slice_x0;
    logic [BlockColW-1:0] slice_blocks;
    logic [BlockRowW-1:0] row;
    logic [BlockNumW-1:0] n;
    logic [BlockNumW-1:0] nb;
    logic                 seg_first;
    logic                 seg_last;
    logic                 slice_last;
    logic                 row_last;
    logic                 frame_last;
  } sch_tag_t;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [DimW-1:0]      frame_w;
    logic [DimW-1:0]      frame_h;
    logic [DimW-1:0]      slice_w;
    logic [DimW-1:0]      slice_h;
    logic                 depth10;
    logic [3:0]           bpp;
    logic [QpW-1:0]       qp_init;
    logic [31:0]          fm_base;
    logic [SliceColW-1:0] spr;
    logic [DimW-1:0]      last_w;
    logic [BudgetW-1:0]   budget;
    logic [BeatOffW-1:0]  slice_beats;
    logic [7:0]           reserve_f;
    logic [9:0]           reserve_t;
  } sch_fmt_t;

  typedef struct packed {
    logic [QpW-1:0]        qp;
    logic signed [ThW-1:0] th;
  } sch_qpt_t;

  typedef struct packed {
    logic                 partial;
    logic [SliceColW-1:0] win_col0;
    logic [SliceColW-1:0] win_col1;
    logic [SliceRowW-1:0] win_row0;
    logic [SliceRowW-1:0] win_row1;
  } sch_win_t;

  // ---------------------------------------------------------------------------
  // Coded block
  // ---------------------------------------------------------------------------
  typedef logic [ValW-1:0] sch_val_t;

  typedef struct packed {
    sch_val_t [BlockPixels-1:0] val;
    logic [3:0][KW-1:0]         k;
    logic [3:0][GroupLenW-1:0]  len;
  } sch_comp_code_t;

  typedef struct packed {
    sch_mode_e            mode;
    logic                 two;
    logic [15:0]          map;
    logic [4:0]           offset;
    logic [2:0]           pred;
    logic [HdrLenW-1:0]   hdr_len;
    sch_comp_code_t [2:0] comp;
  } sch_code_t;

  // ---------------------------------------------------------------------------
  // Colour transform
  // ---------------------------------------------------------------------------
  // The conversions work one bit wider than their results, so the top bits of
  // the intermediates are unused by design.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sch_ycc_t rgb_to_ycc(sch_rgb_t px, logic depth10);
    logic signed [CW:0] r, g, b, co, t, cg, y;
    sch_ycc_t out;
    r = depth10 ? {2'b00, px.r} : {4'b0000, px.r[7:0]};
    g = depth10 ? {2'b00, px.g} : {4'b0000, px.g[7:0]};
    b = depth10 ? {2'b00, px.b} : {4'b0000, px.b[7:0]};
    co = r - b;
    t = b + (co >>> 1);
    cg = g - t;
    y = t + (cg >>> 1);
    out.y = y[YW-1:0];
    out.co = co[CW-1:0];
    out.cg = cg[CW-1:0];
    return out;
  endfunction

  function automatic logic [SampleW-1:0] clamp_sample(logic signed [CW+1:0] v, logic depth10);
    logic signed [CW+1:0] top;
    top = depth10 ? 13'sd1023 : 13'sd255;
    if (v < 0) return '0;
    if (v > top) return top[SampleW-1:0];
    return v[SampleW-1:0];
  endfunction

  function automatic sch_rgb_t ycc_to_rgb(sch_ycc_t px, logic depth10);
    logic signed [CW+1:0] y, co, cg, t, r, g, b;
    sch_rgb_t out;
    y = {3'b000, px.y};
    co = {{2{px.co[CW-1]}}, px.co};
    cg = {{2{px.cg[CW-1]}}, px.cg};
    t = y - (cg >>> 1);
    g = cg + t;
    b = t - (co >>> 1);
    r = b + co;
    out.r = clamp_sample(r, depth10);
    out.g = clamp_sample(g, depth10);
    out.b = clamp_sample(b, depth10);
    return out;
  endfunction

  // ---------------------------------------------------------------------------
  // Component helpers
  // ---------------------------------------------------------------------------
  function automatic int unsigned comp_width(int comp, logic depth10);
    int unsigned n;
    n = depth10 ? 10 : 8;
    return (comp == 0) ? n : n + 1;
  endfunction

  // Sample of component comp in unsigned form (Y as is, chroma plus 2^N)
  function automatic logic [CW-1:0] to_unsigned(sch_ycc_t px, int comp, logic depth10);
    logic signed [CW:0] v;
    logic signed [CW:0] offset;
    offset = depth10 ? 12'sd1024 : 12'sd256;
    case (comp)
      0: return {1'b0, px.y};
      1: begin
        v = {px.co[CW-1], px.co} + offset;
        return v[CW-1:0];
      end
      default: begin
        v = {px.cg[CW-1], px.cg} + offset;
        return v[CW-1:0];
      end
    endcase
  endfunction

  // Inverse of to_unsigned, writing component comp of px
  function automatic sch_ycc_t from_unsigned(sch_ycc_t px, int comp, logic [CW-1:0] u,
                                             logic depth10);
    logic signed [CW:0] v;
    logic signed [CW:0] offset;
    sch_ycc_t out;
    out = px;
    offset = depth10 ? 12'sd1024 : 12'sd256;
    v = $signed({1'b0, u}) - offset;
    case (comp)
      0: out.y = u[YW-1:0];
      1: out.co = v[CW-1:0];
      default: out.cg = v[CW-1:0];
    endcase
    return out;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic sch_ycc_t ycc_midpoint(logic depth10);
    sch_ycc_t out;
    out.y  = depth10 ? 10'd512 : 10'd128;
    out.co = '0;
    out.cg = '0;
    return out;
  endfunction

  // ---------------------------------------------------------------------------
  // Midpoint code
  // ---------------------------------------------------------------------------
  // Bits kept per component: index 0 is 8-bit at 6 bpp, 1 is 8-bit at 8 bpp,
  // 2 is 10-bit at 10 bpp
  function automatic int unsigned rate_index(logic depth10, logic [3:0] bpp);
    if (depth10) return 2;
    return (bpp == 4'd6) ? 0 : 1;
  endfunction

  function automatic int unsigned mid_bits(int comp, int unsigned rate);
    case (rate)
      0: return (comp == 0) ? 2 : 1;
      1: return (comp == 0) ? 3 : ((comp == 1) ? 1 : 2);
      default: return (comp == 0) ? 4 : ((comp == 1) ? 1 : 2);
    endcase
  endfunction

  function automatic int unsigned mid_cost(int unsigned rate);
    case (rate)
      0: return 67;
      1: return 99;
      default: return 115;
    endcase
  endfunction

  function automatic int unsigned two_cost(logic depth10, logic two);
    int unsigned per_color;
    per_color = depth10 ? 32 : 26;
    return two ? 20 + 2 * per_color : 4 + per_color;
  endfunction

  function automatic int unsigned reserve_forced(int unsigned rate);
    case (rate)
      0: return 72;
      1: return 99;
      default: return 115;
    endcase
  endfunction

  function automatic int unsigned reserve_tail(logic depth10);
    return depth10 ? 519 : 495;
  endfunction

  // Smallest number of blocks in a full slice for the rate
  function automatic int unsigned min_slice_blocks(int unsigned rate);
    case (rate)
      0: return 21;
      1: return 18;
      default: return 12;
    endcase
  endfunction

  function automatic int unsigned comp_max_step(logic depth10);
    return depth10 ? 88 : 80;
  endfunction

  // ---------------------------------------------------------------------------
  // Quantizer shifts
  // ---------------------------------------------------------------------------
  function automatic int unsigned qp_shift(int comp, logic [QpW-1:0] qp);
    return (comp == 0) ? (int'(qp) >> 1) : ((int'(qp) + 1) >> 1);
  endfunction

  function automatic logic [QpW-1:0] qp_max(logic depth10);
    return depth10 ? QpW'(QpMax10) : QpW'(QpMax8);
  endfunction

  // ---------------------------------------------------------------------------
  // Golomb-Rice
  // ---------------------------------------------------------------------------
  function automatic logic [ValW-1:0] map_signed(logic signed [ValW-1:0] q);
    return (q >= 0) ? {q[ValW-2:0], 1'b0} : ~{q[ValW-2:0], 1'b0};
  endfunction

  function automatic logic signed [ValW-1:0] unmap_signed(logic [ValW-1:0] m);
    return m[0] ? -$signed({1'b0, m[ValW-1:1]}) - 1 : $signed({1'b0, m[ValW-1:1]});
  endfunction

  function automatic int unsigned gr_length(logic [ValW-1:0] m, logic [KW-1:0] k, logic depth10);
    logic [ValW-1:0] q;
    q = m >> k;
    if (q < ValW'(QCap)) return int'(q) + 1 + int'(k);
    return QCap + (depth10 ? 14 : 12);
  endfunction

endpackage
