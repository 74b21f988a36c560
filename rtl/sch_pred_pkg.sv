// =============================================================================
// sch_pred_pkg.sv : prediction and quantizer arithmetic of both directions
// =============================================================================

package sch_pred_pkg;

  import sch_pkg::*;

  // ---------------------------------------------------------------------------
  // Working widths
  // ---------------------------------------------------------------------------
  localparam int SmpW = 13;
  localparam int ShiftW = 4;
  localparam int LevelW = ValW;
  localparam int KSumW = ValW + 2;
  localparam int ChooseErrW = 14;
  // Window of the line pair above, read by the neighbourhood interfaces only
  /* verilator lint_off UNUSEDPARAM */
  localparam int NbrWinCols = 40;
  localparam int NbrWinLeft = 16;
  /* verilator lint_on UNUSEDPARAM */
  localparam int NumPredictors = 7;

  typedef logic signed [SmpW-1:0] sch_smp_t;
  typedef logic signed [LevelW-1:0] sch_level_t;
  typedef logic [2:0][3:0][KW-1:0] sch_kctx_t;

  // Some helpers take arguments or work in widths they do not fully use, so
  // that every component and depth calls them alike.
  /* verilator lint_off UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Component ranges
  // ---------------------------------------------------------------------------
  function automatic sch_smp_t comp_high(int comp, logic depth10);
    return depth10 ? SmpW'(1023) : SmpW'(255);
  endfunction

  function automatic sch_smp_t comp_low(int comp, logic depth10);
    if (comp == 0) return '0;
    return depth10 ? -SmpW'(1023) : -SmpW'(255);
  endfunction

  function automatic sch_smp_t comp_mid(int comp, logic depth10);
    if (comp != 0) return '0;
    return depth10 ? SmpW'(512) : SmpW'(128);
  endfunction

  function automatic sch_smp_t clamp_comp(sch_smp_t v, int comp, logic depth10);
    sch_smp_t low;
    sch_smp_t high;
    low  = comp_low(comp, depth10);
    high = comp_high(comp, depth10);
    if (v < low) return low;
    if (v > high) return high;
    return v;
  endfunction

  // Component comp of a pixel, sign extended
  function automatic sch_smp_t get_comp(sch_ycc_t px, int comp);
    case (comp)
      0:       return SmpW'($signed({1'b0, px.y}));
      1:       return SmpW'(px.co);
      default: return SmpW'(px.cg);
    endcase
  endfunction

  // Writes component comp of px; v must lie in the component's range
  function automatic sch_ycc_t set_comp(sch_ycc_t px, int comp, sch_smp_t v);
    sch_ycc_t out;
    out = px;
    case (comp)
      0:       out.y = v[YW-1:0];
      1:       out.co = v[CW-1:0];
      default: out.cg = v[CW-1:0];
    endcase
    return out;
  endfunction

  // ---------------------------------------------------------------------------
  // Lossless-JPEG predictors
  // ---------------------------------------------------------------------------
  function automatic sch_smp_t dpcm_predict(logic [2:0] index, sch_smp_t a, sch_smp_t b,
                                            sch_smp_t c, int comp, logic depth10);
    logic signed [SmpW:0] p;
    case (index)
      3'd1:    p = (SmpW + 1)'(a);
      3'd2:    p = (SmpW + 1)'(b);
      3'd3:    p = (SmpW + 1)'(c);
      3'd4:    p = (SmpW + 1)'(a) + (SmpW + 1)'(b) - (SmpW + 1)'(c);
      3'd5:    p = (SmpW + 1)'(a) + (((SmpW + 1)'(b) - (SmpW + 1)'(c)) >>> 1);
      3'd6:    p = (SmpW + 1)'(b) + (((SmpW + 1)'(a) - (SmpW + 1)'(c)) >>> 1);
      default: p = ((SmpW + 1)'(a) + (SmpW + 1)'(b)) >>> 1;
    endcase
    // every predictor of in-range neighbours lies within two ranges
    return clamp_comp(SmpW'(p), comp, depth10);
  endfunction

  // Residual of a DPCM sample, x - dpcm_predict(index, a, b, c), written so
  // that the left neighbour a passes a single adder. The clamp of the
  // prediction becomes a comparison made beside that adder.
  function automatic sch_smp_t dpcm_error(logic [2:0] index, sch_smp_t a, sch_smp_t b, sch_smp_t c,
                                          sch_smp_t x, int comp, logic depth10);
    logic signed [SmpW+2:0] sum;
    logic signed [SmpW+2:0] open;
    logic signed [SmpW+2:0] high;
    logic signed [SmpW+2:0] low;
    logic                   halved;
    high = (SmpW + 3)'(comp_high(comp, depth10));
    low = (SmpW + 3)'(comp_low(comp, depth10));
    halved = 1'b0;
    case (index)
      3'd2: return x - clamp_comp(b, comp, depth10);
      3'd3: return x - clamp_comp(c, comp, depth10);
      3'd4: begin
        sum  = (SmpW + 3)'(a) + (SmpW + 3)'(b) - (SmpW + 3)'(c);
        open = (SmpW + 3)'(x) - (SmpW + 3)'(a) - (SmpW + 3)'(b) + (SmpW + 3)'(c);
      end
      3'd5: begin
        sum  = (SmpW + 3)'(a) + (((SmpW + 3)'(b) - (SmpW + 3)'(c)) >>> 1);
        open = (SmpW + 3)'(x) - (SmpW + 3)'(a) - (((SmpW + 3)'(b) - (SmpW + 3)'(c)) >>> 1);
      end
      3'd6: begin
        sum = (SmpW + 3)'(a) + 2 * (SmpW + 3)'(b) - (SmpW + 3)'(c);
        open = (2 * (SmpW + 3)'(x) - (SmpW + 3)'(a) - 2 * (SmpW + 3)'(b) + (SmpW + 3)'(c) + 1) >>> 1;
        halved = 1'b1;
      end
      3'd7: begin
        sum    = (SmpW + 3)'(a) + (SmpW + 3)'(b);
        open   = (2 * (SmpW + 3)'(x) - (SmpW + 3)'(a) - (SmpW + 3)'(b) + 1) >>> 1;
        halved = 1'b1;
      end
      default: begin
        sum  = (SmpW + 3)'(a);
        open = (SmpW + 3)'(x) - (SmpW + 3)'(a);
      end
    endcase
    if (halved ? sum > 2 * high + 1 : sum > high) return x - SmpW'(high);
    if (halved ? sum < 2 * low : sum < low) return x - SmpW'(low);
    return SmpW'(open);
  endfunction

  // The same for a sample whose left neighbour is the reconstruction
  // clamp(base - remainder) of the sample before. Only the remainder is late,
  // so every other operand is summed first and the remainder added last.
  function automatic sch_smp_t dpcm_error_after(logic [2:0] index, sch_smp_t base,
                                                sch_smp_t remainder, sch_smp_t b, sch_smp_t c,
                                                sch_smp_t x, int comp, logic depth10);
    logic signed [SmpW+2:0] offset;
    logic signed [SmpW+2:0] early;
    logic signed [SmpW+2:0] rest;
    logic signed [SmpW+2:0] high;
    logic signed [SmpW+2:0] low;
    logic signed [SmpW+2:0] late;
    logic                   halved;
    high = (SmpW + 3)'(comp_high(comp, depth10));
    low  = (SmpW + 3)'(comp_low(comp, depth10));
    late = (SmpW + 3)'(remainder);
    if (index == 3'd2 || index == 3'd3) begin
      return dpcm_error(index, base, b, c, x, comp, depth10);
    end

    // neighbour clamped to the component range
    if (late < (SmpW + 3)'(base) - high)
      return dpcm_error(index, SmpW'(high), b, c, x, comp, depth10);
    if (late > (SmpW + 3)'(base) - low)
      return dpcm_error(index, SmpW'(low), b, c, x, comp, depth10);

    // prediction (a + offset) >> halved with a = base - remainder
    halved = index == 3'd6 || index == 3'd7;
    case (index)
      3'd4: offset = (SmpW + 3)'(b) - (SmpW + 3)'(c);
      3'd5: offset = ((SmpW + 3)'(b) - (SmpW + 3)'(c)) >>> 1;
      3'd6: offset = 2 * (SmpW + 3)'(b) - (SmpW + 3)'(c);
      3'd7: offset = (SmpW + 3)'(b);
      default: offset = '0;
    endcase
    early = (SmpW + 3)'(base) + offset;
    if (late < early - (halved ? 2 * high + 1 : high)) return x - SmpW'(high);
    if (late > early - (halved ? 2 * low : low)) return x - SmpW'(low);
    if (halved) begin
      rest = 2 * (SmpW + 3)'(x) - early + 1;
      return SmpW'((rest + late) >>> 1);
    end
    rest = (SmpW + 3)'(x) - early;
    return SmpW'(rest + late);
  endfunction

  // Index 1..7 of the lowest error, ties to the lower index
  function automatic logic [2:0] pick_predictor(logic [NumPredictors-1:0][ChooseErrW-1:0] error);
    logic [2:0] best;
    logic [ChooseErrW-1:0] lowest;
    best   = 3'd1;
    lowest = error[0];
    for (int index = 1; index < NumPredictors; index++) begin
      if (error[index] < lowest) begin
        best   = 3'(index + 1);
        lowest = error[index];
      end
    end
    return best;
  endfunction

  // ---------------------------------------------------------------------------
  // Power-of-two quantizer
  // ---------------------------------------------------------------------------
  function automatic logic [ShiftW-1:0] shift_of(int comp, logic [QpW-1:0] qp);
    return ShiftW'(qp_shift(comp, qp));
  endfunction

  function automatic sch_level_t quant_pow2(sch_smp_t e, logic [ShiftW-1:0] s);
    logic [SmpW-1:0] magnitude;
    logic [  SmpW:0] rounded;
    logic [  SmpW:0] q;
    magnitude = e < 0 ? SmpW'(-e) : SmpW'(e);
    rounded   = (SmpW + 1)'(magnitude) + ((s == '0) ? '0 : ((SmpW + 1)'(1) << (s - 1'b1)));
    q         = rounded >> s;
    return e < 0 ? -LevelW'(q) : LevelW'(q);
  endfunction

  function automatic sch_smp_t recon_pow2(sch_smp_t pred, sch_level_t q, logic [ShiftW-1:0] s,
                                          int comp, logic depth10);
    logic signed [LevelW+10:0] sum;
    sum = (LevelW + 11)'(pred) + ((LevelW + 11)'(q) <<< s);
    if (sum < (LevelW + 11)'(comp_low(comp, depth10))) return comp_low(comp, depth10);
    if (sum > (LevelW + 11)'(comp_high(comp, depth10))) return comp_high(comp, depth10);
    return SmpW'(sum);
  endfunction

  // Difference between a residual and its quantized value, e - q * 2^s. It
  // lies in (-2^(s-1), 2^(s-1)] and depends only on the low s bits and the
  // sign of e, so recon = clamp(source - remainder) follows without the level.
  function automatic sch_smp_t pow2_remainder(sch_smp_t e, logic [ShiftW-1:0] s);
    sch_smp_t low;
    logic     top;
    logic     rest_zero;
    if (s == '0) return '0;
    top       = 1'b0;
    rest_zero = 1'b1;
    for (int bit_index = 0; bit_index < SmpW; bit_index++) begin
      if (bit_index == int'(s) - 1) top = e[bit_index];
      if (bit_index < int'(s) - 1 && e[bit_index]) rest_zero = 1'b0;
    end
    for (int bit_index = 0; bit_index < SmpW; bit_index++) begin
      low[bit_index] = (bit_index < int'(s)) ? e[bit_index] : top;
    end
    // A negative residual exactly half way rounds away from zero.
    return (e < 0 && top && rest_zero) ? -low : low;
  endfunction

  // ---------------------------------------------------------------------------
  // Cost cap of the decision
  // ---------------------------------------------------------------------------
  // Largest cost of a transform, DPCM or block-prediction candidate: the raw
  // block, 16 (3N + 2) bits, up to QP N - 2, and three block budgets above
  function automatic int unsigned cost_cap(int unsigned rate, logic [QpW-1:0] qp);
    if (rate == 2) return (qp <= QpW'(8)) ? 512 : 480;
    if (qp <= QpW'(6)) return 416;
    return (rate == 0) ? 288 : 384;
  endfunction

  // ---------------------------------------------------------------------------
  // k context
  // ---------------------------------------------------------------------------
  function automatic logic [KW-1:0] k_default(int comp, logic [QpW-1:0] qp);
    int unsigned s;
    s = qp_shift(comp, qp);
    return (s >= 2) ? '0 : KW'(2 - s);
  endfunction

  // k a column keeps after an adaptive block, from the sum of the group's four
  // mapped levels
  function automatic logic [KW-1:0] k_next(logic [KSumW-1:0] sum, logic depth10);
    logic [KSumW-1:0] quarter;
    logic [KW-1:0] length;
    quarter = sum >> 2;
    length  = '0;
    for (int bit_index = 0; bit_index < KSumW; bit_index++) begin
      if (quarter[bit_index]) length = KW'(bit_index + 1);
    end
    if (depth10 ? length > KW'(13) : length > KW'(11)) return depth10 ? KW'(13) : KW'(11);
    return length;
  endfunction

  function automatic logic [KSumW-1:0] group_sum(sch_comp_code_t code, int group);
    logic [KSumW-1:0] sum;
    sum = '0;
    for (int index = 0; index < 4; index++) begin
      sum = sum + KSumW'(code.val[4*group+index]);
    end
    return sum;
  endfunction

  function automatic logic adaptive_mode(sch_mode_e mode);
    return mode == ModeXform || mode == ModeDpcm || mode == ModeBp;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
