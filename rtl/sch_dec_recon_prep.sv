// =============================================================================
// sch_dec_recon_prep.sv : block-wide reconstruction ahead of the wavefront
// =============================================================================

module sch_dec_recon_prep
  import sch_pkg::*;
  import sch_pred_pkg::*;
  import sch_xform_pkg::*;
  import sch_dec_recon_pkg::*;
#(
    parameter bit SCH_HAS_BP = 1'b1
) (
    input  rc_in_t      blk,
    input  sch_window_t window,
    output rc_pre_t     pre
);

  // ===========================================================================
  // Sample rebuild
  // ===========================================================================

  function automatic logic [CW-1:0] midpoint_sample(logic [CW-1:0] code, int comp,
                                                    int unsigned rate_sel, logic wide);
    logic [ShiftW-1:0] shift;
    logic [    CW-1:0] kept;
    shift = ShiftW'(comp_width(comp, wide) - mid_bits(comp, rate_sel));
    kept  = code << shift;
    return kept | (CW'(1) << (shift - 1'b1));
  endfunction

  // A chroma colour of unsigned zero lies one below the range; only corrupted
  // data carries it, and it is clamped like every other reconstruction.
  function automatic logic [CW-1:0] color_sample(logic [CW-1:0] value, int comp);
    logic [CW-1:0] sample;
    sample = value;
    if (comp != 0 && sample == '0) sample = CW'(1);
    return sample;
  endfunction

  // ===========================================================================
  // Block fields
  // ===========================================================================

  logic                                                     depth10;
  logic                                                     left_edge;
  logic                                                     above;
  logic      [              2:0][     ShiftW-1:0]           shift;
  rc_level_t [              2:0][BlockPixels-1:0]           level;
  logic      [NumPredictors-1:0][ ChooseErrW-1:0]           error;
  sch_smp_t  [              2:0][            1:0]           half_pred;
  rc_haar_t  [              2:0][            1:0][1:0][3:0] haar;
  sch_blk_t                                                 pix;
  sch_val_t  [              2:0][BlockPixels-1:0]           code;
  logic      [    BlockColW-1:0]                            right;
  logic      [              5:0]                            low;
  logic      [              5:0]                            high;

  assign depth10 = blk.fmt.depth10;
  assign left_edge = blk.tag.col == '0;
  assign above = blk.tag.row != '0;
  assign right = blk.tag.slice_blocks - blk.tag.col;

  assign shift = blk.shift;
  assign level = blk.level;

  // Midpoint codes and two-color colours travel as levels, so they are
  // mapped back to their coded values. Their fields are narrower than
  // sch_val_t.
  always_comb begin
    for (int comp = 0; comp < 3; comp++) begin
      for (int i = 0; i < BlockPixels; i++) begin
        code[comp][i] = map_signed(LevelW'(level[comp][i]));
      end
    end
  end

  // Reference columns of block prediction stay inside the slice
  always_comb begin
    case (blk.tag.col)
      BlockColW'(0): low = 6'(WinX0);
      BlockColW'(1): low = 6'(WinX0 - BlockW);
      default:       low = '0;
    endcase
    case (right)
      BlockColW'(1): high = 6'(WinX0 + BlockW - 1);
      BlockColW'(2): high = 6'(WinX0 + 2 * BlockW - 1);
      default:       high = 6'(WinPixels - 1);
    endcase
  end

  rc_pre_dpcm_t  dpcm_body;
  rc_pre_xform_t xform_body;

  always_comb begin
    dpcm_body.level = level;
    dpcm_body.error = error;
    for (int x = 0; x <= BlockW; x++) begin
      dpcm_body.upper[x] = window[1][WinX0-1+x];
    end
    xform_body.half_pred = half_pred;
    xform_body.haar      = haar;
  end

  always_comb begin
    pre            = '0;
    pre.tag        = blk.tag;
    pre.mode       = blk.mode;
    pre.depth10    = depth10;
    pre.left_edge  = left_edge;
    pre.above      = above;
    pre.shift      = shift;
    pre.bp_refused = !SCH_HAS_BP && blk.mode == ModeBp;
    case (blk.mode)
      ModeMid: pre.block_qp = qp_max(depth10);
      ModeTwo: pre.block_qp = '0;
      default: pre.block_qp = blk.qp;
    endcase

    case (blk.mode)
      ModeDpcm:  pre.body = RcPreBodyW'(dpcm_body);
      ModeXform: pre.body = RcPreBodyW'(xform_body);
      default:   pre.body = RcPreBodyW'(pix);
    endcase
  end

  // ===========================================================================
  // DPCM predictor errors
  // ===========================================================================

  always_comb begin
    for (int index = 0; index < NumPredictors; index++) begin
      logic [ChooseErrW-1:0] sum;
      sum = '0;
      for (int x = 0; x < BlockW; x++) begin
        sch_smp_t a, b, c, p, d;
        b = get_comp(window[0][WinX0+x], 0);
        a = get_comp(window[1][WinX0+x-1], 0);
        c = get_comp(window[0][WinX0+x-1], 0);
        if (x == 0 && left_edge) begin
          a = b;
          c = b;
        end
        p   = dpcm_predict(3'(index + 1), a, b, c, 0, depth10);
        d   = p - get_comp(window[1][WinX0+x], 0);
        sum = sum + ChooseErrW'(d < 0 ? -d : d);
      end
      error[index] = sum;
    end
  end

  // ===========================================================================
  // Transform, dequantization and Haar stage
  // ===========================================================================

  always_comb begin
    for (int comp = 0; comp < 3; comp++) begin
      for (int half = 0; half < 2; half++) begin
        sch_smp_t [3:0] above_half;
        for (int x = 0; x < 4; x++) begin
          above_half[x] = get_comp(window[1][WinX0+4*half+x], comp);
        end
        half_pred[comp][half] = xf_half_pred(above_half, above, comp, depth10);
        for (int freq = 0; freq < 4; freq++) begin
          rc_dq_t sum_value, diff_value;
          sum_value  = rc_dequant_mul(level[comp][xf_index(freq, 0, half)], freq, shift[comp]);
          diff_value = rc_dequant_mul(level[comp][xf_index(freq, 1, half)], freq, shift[comp]);
          for (int line = 0; line < 2; line++) begin
            haar[comp][half][line][freq] = rc_haar_inv(sum_value, diff_value, line[0]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Midpoint, two-color and block prediction
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < BlockPixels; i++) begin
      pix[i] = ycc_midpoint(depth10);
      case (blk.mode)
        ModeMid: begin
          for (int comp = 0; comp < 3; comp++) begin
            pix[i] = from_unsigned(
              pix[i],
              comp,
              midpoint_sample(
                code[comp][i][CW-1:0], comp, int'(blk.fmt.rate), depth10
              ),
              depth10
            );
          end
        end
        ModeTwo: begin
          for (int comp = 0; comp < 3; comp++) begin
            pix[i] = from_unsigned(
              pix[i],
              comp,
              color_sample(
                code[comp][(blk.two&&blk.map[i])?1 : 0][CW-1:0], comp
              ),
              depth10
            );
          end
        end
        ModeBp: begin
          if (SCH_HAS_BP) begin
            logic [5:0] column;
            sch_ycc_t source;
            column = 6'(blk.offset) + 6'(i % BlockW);
            if (column < low) column = low;
            if (column > high) column = high;
            source = '0;
            for (int x = 0; x < WinPixels; x++) begin
              if (column == 6'(x)) source = window[i/BlockW][x];
            end
            for (int comp = 0; comp < 3; comp++) begin
              sch_smp_t reference;
              reference = above ? get_comp(source, comp) : comp_mid(comp, depth10);
              pix[i] = set_comp(
                pix[i],
                comp,
                recon_pow2(
                  reference, rc_level_limit(level[comp][i]), shift[comp], comp, depth10)
              );
            end
          end
        end
        default: ;
      endcase
    end
  end

endmodule
