// =============================================================================
// sch_dec_recon_pkg.sv : records of the reconstruction stages
// =============================================================================

package sch_dec_recon_pkg;

  import sch_pkg::*;
  import sch_pred_pkg::*;
  import sch_xform_pkg::*;
  import sch_dec_parse_pkg::LevelFullW;

  // ---------------------------------------------------------------------------
  // Line pair above
  // ---------------------------------------------------------------------------
  localparam int WinCols = 5;
  localparam int WinPixels = WinCols * BlockW;
  localparam int WinX0 = 2 * BlockW;
  // Rounded up to a power of two, so that no address is out of range, also
  // from a random start state
  localparam int AboveWords = 2 * (1 << BlockColW);
  localparam int AboveAddrW = $clog2(AboveWords);
  localparam int LineW = BlockW * YccW;
  localparam int WinIdxW = BlockColW + 1;

  typedef sch_ycc_t [BlockW-1:0] sch_line_t;
  typedef sch_line_t [1:0] sch_column_t;
  typedef sch_ycc_t [1:0][WinPixels-1:0] sch_window_t;

  // ---------------------------------------------------------------------------
  // Parsed levels and transform widths
  // ---------------------------------------------------------------------------
  // Corrupted 10-bit data with k of 12 or 13 parses levels of up to 16 bits,
  // two more than sch_level_t, and the inverse transform widens with them.
  localparam int RcLevelW = LevelFullW;
  localparam int RcDqW = RcLevelW + MfW + MaxShift;
  localparam int RcHaarW = RcDqW + 1;
  localparam int RcCoreW = RcHaarW + 3;
  localparam int RcRoundW = RcCoreW - RoundShift + 1;

  typedef logic signed [RcLevelW-1:0] rc_level_t;
  typedef logic signed [RcDqW-1:0] rc_dq_t;
  typedef logic signed [RcHaarW-1:0] rc_haar_t;
  typedef logic signed [RcCoreW-1:0] rc_core_t;
  typedef rc_haar_t [3:0] rc_haar4_t;
  typedef rc_core_t [3:0] rc_core4_t;

  // ---------------------------------------------------------------------------
  // Stage records
  // ---------------------------------------------------------------------------
  // Format of the frame a block belongs to, taken with the block
  typedef struct packed {
    logic                 depth10;
    logic [1:0]           rate;
    logic [BlockColW-1:0] cols;
  } rc_fmt_t;

  // Levels are unmapped and shifts decoded on the take, ahead of the
  // dequantization in the block stage.
  typedef struct packed {
    sch_tag_t                         tag;
    logic [QpW-1:0]                   qp;
    sch_mode_e                        mode;
    logic                             two;
    logic [15:0]                      map;
    logic [4:0]                       offset;
    logic [2:0][ShiftW-1:0]           shift;
    rc_level_t [2:0][BlockPixels-1:0] level;
    rc_fmt_t                          fmt;
  } rc_in_t;

  // A block needs the fields of its own mode only, so the block stage keeps
  // them in one shared body: the DPCM fields, the transform's Haar outputs
  // or the finished samples of the other modes.
  typedef struct packed {
    rc_level_t [2:0][BlockPixels-1:0]         level;
    sch_ycc_t [BlockW:0]                      upper;
    logic [NumPredictors-1:0][ChooseErrW-1:0] error;
  } rc_pre_dpcm_t;

  typedef struct packed {
    sch_smp_t [2:0][1:0]           half_pred;
    rc_haar_t [2:0][1:0][1:0][3:0] haar;
  } rc_pre_xform_t;

  localparam int RcPreDpcmW = $bits(rc_pre_dpcm_t);
  localparam int RcPreXformW = $bits(rc_pre_xform_t);
  localparam int RcPreBodyW = RcPreXformW > RcPreDpcmW ? RcPreXformW : RcPreDpcmW;

  typedef struct packed {
    sch_tag_t               tag;
    sch_mode_e              mode;
    logic [QpW-1:0]         block_qp;
    logic                   bp_refused;
    logic                   depth10;
    logic                   left_edge;
    logic                   above;
    logic [2:0][ShiftW-1:0] shift;
    logic [RcPreBodyW-1:0]  body;
  } rc_pre_t;

  typedef struct packed {
    sch_tag_t       tag;
    sch_mode_e      mode;
    logic [QpW-1:0] qp;
    logic           bp_refused;
  } rc_info_t;

  // ---------------------------------------------------------------------------
  // DPCM wavefront
  // ---------------------------------------------------------------------------
  localparam int DeltaW = 12;
  localparam int StepW = SmpW + 3;

  typedef logic signed [DeltaW-1:0] rc_delta_t;

  // Levels are held as their dequantized steps q 2^s, formed on the take. A
  // DPCM block keeps its steps and the line above in the body, and a block of
  // another mode its finished samples.
  typedef struct packed {
    rc_delta_t [2:0][BlockPixels-1:0] delta;
    sch_ycc_t [BlockW:0]              upper;
  } rc_blk_dpcm_t;

  localparam int RcBlkDpcmW = $bits(rc_blk_dpcm_t);
  localparam int RcBlkBodyW = RcBlkDpcmW > $bits(sch_blk_t) ? RcBlkDpcmW : $bits(sch_blk_t);

  typedef struct packed {
    rc_info_t              info;
    logic                  dpcm;
    logic                  depth10;
    logic                  left_edge;
    logic [2:0]            pred;
    logic [RcBlkBodyW-1:0] body;
  } rc_blk_t;

  // One column pair of line 1, handed on from line 0 one step later
  typedef struct packed {
    rc_info_t             info;
    logic [1:0]           pair;
    logic                 dpcm;
    logic                 depth10;
    logic                 left_edge;
    logic [2:0]           pred;
    rc_delta_t [2:0][1:0] delta;
    sch_ycc_t [1:0]       own;
    sch_ycc_t [1:0]       upper;
  } rc_pair_t;

  // Dequantized step q 2^s of a DPCM sample, saturated to 12 bits. A prediction
  // in range plus 2047 or minus 2048 always clamps, so the sample equals
  // clamp(pred + q 2^s) for every level and every shift up to 10 (QP 19).
  function automatic rc_delta_t dpcm_delta(rc_level_t q, logic [ShiftW-1:0] s);
    logic signed [RcLevelW+10:0] full;
    full = (RcLevelW + 11)'(q) <<< s;
    if (full > (RcLevelW + 11)'(2 ** (DeltaW - 1) - 1)) return {1'b0, {(DeltaW - 1) {1'b1}}};
    if (full < -(RcLevelW + 11)'(2 ** (DeltaW - 1))) return {1'b1, {(DeltaW - 1) {1'b0}}};
    return DeltaW'(full);
  endfunction

  // Reconstruction of one DPCM sample, clamp(clamp(pred) + delta), written so
  // that the left neighbour a meets only comparisons with thresholds and a
  // single adder. Every other operand is summed first, because a is the
  // sample before in the same clock.
  function automatic sch_smp_t dpcm_sample(logic [2:0] pred, sch_smp_t a, sch_smp_t b, sch_smp_t c,
                                           rc_delta_t delta, int comp, logic depth10);
    logic signed [StepW-1:0] high;
    logic signed [StepW-1:0] low;
    logic signed [StepW-1:0] top;
    logic signed [StepW-1:0] bottom;
    logic signed [StepW-1:0] offset;
    logic signed [StepW-1:0] rise;
    logic signed [StepW-1:0] sum;
    logic                    halved;
    high = StepW'(comp_high(comp, depth10));
    low  = StepW'(comp_low(comp, depth10));

    // predictors without the left neighbour
    if (pred == 3'd2 || pred == 3'd3) begin
      sum = StepW'(pred == 3'd2 ? b : c);
      if (sum > high) sum = high;
      if (sum < low) sum = low;
      sum = sum + StepW'(delta);
      if (sum > high) return SmpW'(high);
      if (sum < low) return SmpW'(low);
      return SmpW'(sum);
    end

    // prediction (a + offset) >> halved
    halved = !(pred == 3'd1 || pred == 3'd4 || pred == 3'd5);
    case (pred)
      3'd1:    offset = '0;
      3'd4:    offset = StepW'(b) - StepW'(c);
      3'd5:    offset = (StepW'(b) - StepW'(c)) >>> 1;
      3'd6:    offset = 2 * StepW'(b) - StepW'(c);
      default: offset = StepW'(b);
    endcase
    top    = halved ? 2 * high + 1 : high;
    bottom = halved ? 2 * low : low;
    rise   = offset + (halved ? 2 * StepW'(delta) : StepW'(delta));

    // prediction clamped, then the sample
    if (StepW'(a) > top - offset) begin
      sum = high + StepW'(delta);
      return sum > high ? SmpW'(high) : (sum < low ? SmpW'(low) : SmpW'(sum));
    end
    if (StepW'(a) < bottom - offset) begin
      sum = low + StepW'(delta);
      return sum > high ? SmpW'(high) : (sum < low ? SmpW'(low) : SmpW'(sum));
    end
    if (StepW'(a) > top - rise) return SmpW'(high);
    if (StepW'(a) < bottom - rise) return SmpW'(low);
    sum = StepW'(a) + rise;
    return halved ? SmpW'(sum >>> 1) : SmpW'(sum);
  endfunction

  // ---------------------------------------------------------------------------
  // Level unmapping and limits
  // ---------------------------------------------------------------------------
  function automatic rc_level_t rc_unmap(logic [RcLevelW-1:0] m);
    return m[0] ? -$signed({1'b0, m[RcLevelW-1:1]}) - 1 : $signed({1'b0, m[RcLevelW-1:1]});
  endfunction

  // Level for recon_pow2, limited to the range of sch_level_t. A level at or
  // past either end clamps every sample, because a component spans fewer
  // than 2048 values.
  function automatic sch_level_t rc_level_limit(rc_level_t q);
    if (q > RcLevelW'(2 ** (LevelW - 1) - 1)) return {1'b0, {(LevelW - 1) {1'b1}}};
    if (q < -RcLevelW'(2 ** (LevelW - 1))) return {1'b1, {(LevelW - 1) {1'b0}}};
    return LevelW'(q);
  endfunction

  // ---------------------------------------------------------------------------
  // Inverse transform at the parsed level width
  // ---------------------------------------------------------------------------
  // The steps follow xf_dequant_mul, xf_haar_inv, xf_core_inv and xf_recon of
  // the transform package, two bits wider.
  function automatic rc_dq_t rc_dequant_mul(rc_level_t level, int unsigned freq,
                                            logic [ShiftW-1:0] s);
    rc_dq_t product;
    product = RcDqW'(level) * $signed({1'b0, xf_mf(freq)});
    return product <<< s;
  endfunction

  function automatic rc_haar_t rc_haar_inv(rc_dq_t sum, rc_dq_t diff, logic line);
    return line ? RcHaarW'(sum) - RcHaarW'(diff) : RcHaarW'(sum) + RcHaarW'(diff);
  endfunction

  function automatic rc_core4_t rc_core_inv(rc_haar4_t a);
    rc_core_t a0, a1, a2, a3;
    rc_core4_t x;
    a0   = RcCoreW'(a[0]);
    a1   = RcCoreW'(a[1]);
    a2   = RcCoreW'(a[2]);
    a3   = RcCoreW'(a[3]);
    x[0] = a0 + a2 + (a1 <<< 1) + a3;
    x[1] = a0 - a2 + a1 - (a3 <<< 1);
    x[2] = a0 - a2 - a1 + (a3 <<< 1);
    x[3] = a0 + a2 - (a1 <<< 1) - a3;
    return x;
  endfunction

  function automatic sch_smp_t rc_recon(rc_core_t x, sch_smp_t pred, int comp, logic depth10);
    logic signed [RcRoundW-1:0] upper;
    logic signed [  RcRoundW:0] sum;
    upper = RcRoundW'(x >>> RoundShift) + RcRoundW'(x[RoundShift-1]);
    sum   = (RcRoundW + 1)'(upper) + (RcRoundW + 1)'(pred);
    if (sum < (RcRoundW + 1)'(comp_low(comp, depth10))) return comp_low(comp, depth10);
    if (sum > (RcRoundW + 1)'(comp_high(comp, depth10))) return comp_high(comp, depth10);
    return SmpW'(sum);
  endfunction

endpackage
