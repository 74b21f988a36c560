// =============================================================================
// sch_xform_pkg.sv : transform arithmetic of both directions
// =============================================================================

package sch_xform_pkg;

  import sch_pkg::*;
  import sch_pred_pkg::*;

  // ---------------------------------------------------------------------------
  // Working widths
  // ---------------------------------------------------------------------------
  // Residuals of in-range samples lie within +-2046. The widths below hold any
  // residual of SmpW bits, and the widest value, the inverse core transform
  // of four dequantized levels, stays within 43 bits.
  localparam int MaxShift = 10;
  localparam int MfW = 15;
  localparam int CoreW = SmpW + 3;
  localparam int CoefW = CoreW + 1;
  localparam int QProdW = CoefW - 1 + MfW;
  localparam int QSumW = QProdW + 1;
  localparam int DqW = LevelW + MfW + MaxShift;
  localparam int InvHaarW = DqW + 1;
  localparam int InvCoreW = InvHaarW + 3;
  localparam int RoundShift = 16;
  localparam int RoundW = InvCoreW - RoundShift + 1;

  localparam logic [MfW-1:0] MfA = 15'd23170;
  localparam logic [MfW-1:0] MfB = 15'd14654;
  localparam logic [MfW-1:0] Deadzone = 15'd21845;

  typedef logic signed [SmpW-1:0] xf_res_t;
  typedef logic signed [CoreW-1:0] xf_core_t;
  typedef logic signed [CoefW-1:0] xf_coef_t;
  typedef logic [QProdW-1:0] xf_qprod_t;
  typedef logic signed [DqW-1:0] xf_dq_t;
  typedef logic signed [InvHaarW-1:0] xf_ihaar_t;
  typedef logic signed [InvCoreW-1:0] xf_icore_t;

  typedef xf_res_t [3:0] xf_res4_t;
  typedef xf_core_t [3:0] xf_core4_t;
  typedef xf_ihaar_t [3:0] xf_ihaar4_t;
  typedef xf_icore_t [3:0] xf_icore4_t;

  // Frequencies are passed as int and quantizer sums keep their top bits, so
  // some arguments and variables are only partly read.
  /* verilator lint_off UNUSEDSIGNAL */

  // Coefficient and level order of a component: group (frequency) g holds
  // S(h0), S(h1), D(h0), D(h1)
  function automatic int unsigned xf_index(int unsigned freq, int unsigned diff, int unsigned half);
    return 4 * freq + 2 * diff + half;
  endfunction

  function automatic logic [MfW-1:0] xf_mf(int unsigned freq);
    return freq[0] ? MfB : MfA;
  endfunction

  // ---------------------------------------------------------------------------
  // Half-block prediction
  // ---------------------------------------------------------------------------
  // p1 holds the four samples of line P1 above the half
  function automatic sch_smp_t xf_half_pred(sch_smp_t [3:0] p1, logic above_valid, int comp,
                                            logic depth10);
    logic signed [SmpW+1:0] sum;
    if (!above_valid) return comp_mid(comp, depth10);
    sum = (SmpW + 2)'(p1[0]) + (SmpW + 2)'(p1[1]) + (SmpW + 2)'(p1[2]) + (SmpW + 2)'(p1[3]) +
        (SmpW + 2)'(2);
    return SmpW'(sum >>> 2);
  endfunction

  // ---------------------------------------------------------------------------
  // Forward transform
  // ---------------------------------------------------------------------------
  function automatic xf_core4_t xf_core_fwd(xf_res4_t r);
    xf_core_t r0, r1, r2, r3;
    xf_core4_t t;
    r0   = CoreW'(r[0]);
    r1   = CoreW'(r[1]);
    r2   = CoreW'(r[2]);
    r3   = CoreW'(r[3]);
    t[0] = r0 + r1 + r2 + r3;
    t[1] = ((r0 - r3) <<< 1) + r1 - r2;
    t[2] = r0 - r1 - r2 + r3;
    t[3] = r0 - r3 + ((r2 - r1) <<< 1);
    return t;
  endfunction

  function automatic xf_coef_t xf_haar_sum(xf_core_t line0, xf_core_t line1);
    return CoefW'(line0) + CoefW'(line1);
  endfunction

  function automatic xf_coef_t xf_haar_diff(xf_core_t line0, xf_core_t line1);
    return CoefW'(line0) - CoefW'(line1);
  endfunction

  // ---------------------------------------------------------------------------
  // Deadzone quantizer
  // ---------------------------------------------------------------------------
  // The product is |c| * MF, the sign travels beside it to the rounding stage.
  function automatic xf_qprod_t xf_quant_mul(xf_coef_t coef, int unsigned freq);
    logic [CoefW-2:0] magnitude;
    magnitude = coef < 0 ? (CoefW - 1)'(-coef) : (CoefW - 1)'(coef);
    return QProdW'(magnitude) * QProdW'(xf_mf(freq));
  endfunction

  // In-range residuals give |level| < 2^(N+3), which LevelW holds.
  function automatic sch_level_t xf_quant_round(xf_qprod_t product, logic negative,
                                                logic [ShiftW-1:0] s);
    logic [QSumW-1:0] sum;
    logic [QSumW-1:0] magnitude;
    sum = QSumW'(product) + (QSumW'(Deadzone) << s);
    magnitude = sum >> (RoundShift + int'(s));
    return negative ? -LevelW'(magnitude) : LevelW'(magnitude);
  endfunction

  // ---------------------------------------------------------------------------
  // Dequantizer
  // ---------------------------------------------------------------------------
  function automatic xf_dq_t xf_dequant_mul(sch_level_t level, int unsigned freq,
                                            logic [ShiftW-1:0] s);
    xf_dq_t product;
    product = DqW'(level) * $signed({1'b0, xf_mf(freq)});
    return product <<< s;
  endfunction

  // ---------------------------------------------------------------------------
  // Inverse transform
  // ---------------------------------------------------------------------------
  function automatic xf_ihaar_t xf_haar_inv(xf_dq_t sum, xf_dq_t diff, logic line);
    return line ? InvHaarW'(sum) - InvHaarW'(diff) : InvHaarW'(sum) + InvHaarW'(diff);
  endfunction

  function automatic xf_icore4_t xf_core_inv(xf_ihaar4_t a);
    xf_icore_t a0, a1, a2, a3;
    xf_icore4_t x;
    a0   = InvCoreW'(a[0]);
    a1   = InvCoreW'(a[1]);
    a2   = InvCoreW'(a[2]);
    a3   = InvCoreW'(a[3]);
    x[0] = a0 + a2 + (a1 <<< 1) + a3;
    x[1] = a0 - a2 + a1 - (a3 <<< 1);
    x[2] = a0 - a2 - a1 + (a3 <<< 1);
    x[3] = a0 + a2 - (a1 <<< 1) - a3;
    return x;
  endfunction

  // ---------------------------------------------------------------------------
  // Reconstruction
  // ---------------------------------------------------------------------------
  // Only the upper bits of x survive the rounding, so the sum is formed in
  // RoundW bits after the shift with the rounding bit as carry.
  function automatic logic signed [RoundW-1:0] xf_round(xf_icore_t x);
    logic signed [RoundW-1:0] upper;
    upper = RoundW'(x >>> RoundShift);
    return upper + RoundW'(x[RoundShift-1]);
  endfunction

  function automatic sch_smp_t xf_recon(xf_icore_t x, sch_smp_t pred, int comp, logic depth10);
    logic signed [RoundW:0] sum;
    sum = (RoundW + 1)'(xf_round(x)) + (RoundW + 1)'(pred);
    if (sum < (RoundW + 1)'(comp_low(comp, depth10))) return comp_low(comp, depth10);
    if (sum > (RoundW + 1)'(comp_high(comp, depth10))) return comp_high(comp, depth10);
    return SmpW'(sum);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
