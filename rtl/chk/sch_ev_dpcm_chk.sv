// =============================================================================
// sch_ev_dpcm_chk.sv : DPCM evaluator handshake and loop checker
// =============================================================================

module sch_ev_dpcm_chk
  import sch_pkg::*;
  import sch_pred_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    depth10,
    input logic                    nbr_valid,
    input logic                    nbr_ready,
    input sch_tag_t                nbr_tag,
    input sch_blk_t                nbr_pix,
    input logic       [   QpW-1:0] nbr_qp,
    input logic       [       2:0] nbr_pred,
    input logic                    nbr_above_valid,
    input sch_kctx_t               nbr_k,
    input logic                    launch,
    input logic                    last_dpcm,
    input logic                    held,
    input logic       [       5:0] at,
    input logic                    done,
    input logic       [ CostW-1:0] cost,
    input logic       [ DistW-1:0] distortion,
    input sch_code_t               code,
    input sch_blk_t                recon,
    input logic                    step0_seg_first,
    input logic                    step1_seg_first,
    input sch_level_t              step0_level    [2][3][2],
    input sch_level_t              step1_level    [2][3][2],
    input logic       [ShiftW-1:0] step0_shift    [3],
    input sch_smp_t                step0_src      [3][2],
    input sch_smp_t                step0_rec      [2][3][2],
    input logic       [ShiftW-1:0] step1_shift    [3],
    input sch_smp_t                step1_src      [3][2],
    input sch_smp_t                step1_rec      [2][3][2],
    input logic                    line0_active,
    input logic                    line1_active,
    input logic       [       1:0] line0_step,
    input logic       [       1:0] line1_step,
    input logic                    measure0,
    input logic                    measure1,
    input logic                    line0_first    [2][3],
    input logic                    line1_first    [2][3],
    input logic       [       2:0] line0_pred,
    input logic       [       2:0] line1_pred,
    input logic       [ShiftW-1:0] line0_shift    [3],
    input logic       [ShiftW-1:0] line1_shift    [3],
    input sch_smp_t                line0_a        [2][3],
    input sch_smp_t                line0_b        [3][2],
    input sch_smp_t                line0_c        [2][3][2],
    input sch_smp_t                line0_x        [3][2],
    input sch_smp_t                rec0_next      [2][3][2],
    input sch_smp_t                error0_next    [2][3][2],
    input sch_smp_t                line1_a        [2][3],
    input sch_smp_t                line1_b        [2][3][2],
    input sch_smp_t                line1_c        [2][3][2],
    input sch_smp_t                line1_x        [3][2],
    input sch_smp_t                rec1_next      [2][3][2],
    input sch_smp_t                error1_next    [2][3][2]
);

  localparam int NbrW = $bits(sch_tag_t) + $bits(sch_blk_t) + QpW + 3 + 1 + $bits(sch_kctx_t);

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  sch_hs_chk #(
      .WIDTH(NbrW)
  ) u_nbr_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(nbr_valid),
      .ready(nbr_ready),
      .data ({nbr_tag, nbr_pix, nbr_qp, nbr_pred, nbr_above_valid, nbr_k})
  );

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !nbr_ready)
  else $error("%m: nbr ready high in reset");

  a_launch_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) launch |-> held)
  else $error("%m: launch without a waiting block");

  a_launch_spacing :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) launch |=> !launch [* 3])
  else $error("%m: launches closer than four clocks");

  a_done_offset :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) launch |-> ##7 done)
  else $error("%m: no result six clocks after launch");

  a_done_known :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) done |-> !$isunknown(
      {cost, distortion, code, recon}
  ))
  else $error("%m: unknown result");

  // ===========================================================================
  // Neighbourhood contract
  // ===========================================================================

  a_above_valid :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) nbr_valid |-> nbr_above_valid == (nbr_tag.row != '0))
  else $error("%m: above_valid %0d in block row %0d", nbr_above_valid, nbr_tag.row);

  a_predictor :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) nbr_valid |-> nbr_pred inside {[3'd1 : 3'd7]} && (nbr_above_valid || nbr_pred == 3'd1))
  else $error("%m: predictor %0d", nbr_pred);

  a_qp_range :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) nbr_valid |-> nbr_qp <= qp_max(
      depth10
  ))
  else $error("%m: QP %0d above QP_MAX", nbr_qp);

  // ===========================================================================
  // Loop invariants
  // ===========================================================================

  function automatic logic within_bound(sch_smp_t source, sch_smp_t rec, logic [ShiftW-1:0] shift);
    int error;
    int bound;
    error = int'(source) - int'(rec);
    if (error < 0) error = -error;
    bound = (shift == '0) ? 0 : 1 << (int'(shift) - 1);
    return error <= bound;
  endfunction

  // Every sample of both hypotheses stays within the DPCM error bound.
  logic bound_ok0;
  logic bound_ok1;

  always_comb begin
    bound_ok0 = 1'b1;
    bound_ok1 = 1'b1;
    for (int hyp = 0; hyp < 2; hyp++) begin
      for (int comp = 0; comp < 3; comp++) begin
        for (int column = 0; column < 2; column++) begin
          bound_ok0 &= within_bound(
              step0_src[comp][column], step0_rec[hyp][comp][column], step0_shift[comp]
          );
          bound_ok1 &= within_bound(
              step1_src[comp][column], step1_rec[hyp][comp][column], step1_shift[comp]
          );
        end
      end
    end
  end

  a_bound_line0 :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) |at[4:1] |-> bound_ok0)
  else $error("%m: line 0 sample beyond the DPCM error bound");

  a_bound_line1 :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) |at[5:2] |-> bound_ok1)
  else $error("%m: line 1 sample beyond the DPCM error bound");

  // Each step against the predictor, quantizer and reconstruction of the
  // format, for both hypotheses and all components
  function automatic logic step_matches(logic [2:0] index, logic [ShiftW-1:0] shift, sch_smp_t a,
                                        sch_smp_t b0, sch_smp_t c0, sch_smp_t x0, sch_smp_t b1,
                                        sch_smp_t c1, sch_smp_t x1, sch_smp_t rec0, sch_smp_t rec1,
                                        sch_smp_t error0, sch_smp_t error1, int comp, logic wide);
    sch_smp_t   pred;
    sch_smp_t   rec;
    sch_level_t level;
    logic       same;
    pred  = dpcm_predict(index, a, b0, c0, comp, wide);
    level = quant_pow2(x0 - pred, shift);
    rec   = recon_pow2(pred, level, shift, comp, wide);
    same  = rec == rec0 && error0 == x0 - pred;
    pred  = dpcm_predict(index, rec, b1, c1, comp, wide);
    level = quant_pow2(x1 - pred, shift);
    return same && recon_pow2(pred, level, shift, comp, wide) == rec1 && error1 == x1 - pred;
  endfunction

  logic reference_ok0;
  logic reference_ok1;

  always_comb begin
    reference_ok0 = 1'b1;
    reference_ok1 = 1'b1;
    for (int hyp = 0; hyp < 2; hyp++) begin
      for (int comp = 0; comp < 3; comp++) begin
        reference_ok0 &= step_matches(
            line0_pred,
            line0_shift[comp],
            line0_a[hyp][comp],
            line0_b[comp][0],
            line0_c[hyp][comp][0],
            line0_x[comp][0],
            line0_b[comp][1],
            line0_c[hyp][comp][1],
            line0_x[comp][1],
            rec0_next[hyp][comp][0],
            rec0_next[hyp][comp][1],
            error0_next[hyp][comp][0],
            error0_next[hyp][comp][1],
            comp,
            depth10
        );
        reference_ok1 &= step_matches(
            line1_pred,
            line1_shift[comp],
            line1_a[hyp][comp],
            line1_b[hyp][comp][0],
            line1_c[hyp][comp][0],
            line1_x[comp][0],
            line1_b[hyp][comp][1],
            line1_c[hyp][comp][1],
            line1_x[comp][1],
            rec1_next[hyp][comp][0],
            rec1_next[hyp][comp][1],
            error1_next[hyp][comp][0],
            error1_next[hyp][comp][1],
            comp,
            depth10
        );
      end
    end
  end

  a_reference_line0 :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) line0_active |-> reference_ok0)
  else $error("%m: line 0 step differs from the reference predictor and quantizer");

  a_reference_line1 :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) line1_active |-> reference_ok1)
  else $error("%m: line 1 step differs from the reference predictor and quantizer");

  // Without a left neighbour both hypotheses are the same block.
  a_hypotheses_agree0 :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) |at[4:1] &&
      step0_seg_first |-> step0_rec[0] == step0_rec[1] && step0_level[0] == step0_level[1])
  else $error("%m: hypotheses differ on line 0 at a segment start");

  a_hypotheses_agree1 :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) |at[5:2] &&
      step1_seg_first |-> step1_rec[0] == step1_rec[1] && step1_level[0] == step1_level[1])
  else $error("%m: hypotheses differ on line 1 at a segment start");

  // The result picks its hypothesis from the decision seen at offset 4.
  a_decision_steady :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) $past(
      rst_n
  ) && at[5] |-> last_dpcm == $past(
      last_dpcm
  ))
  else $error("%m: decision of the block before changed between offsets 4 and 5");

  int unsigned code_bits;

  always_comb begin
    code_bits = 32'(code.hdr_len);
    for (int comp = 0; comp < 3; comp++) begin
      for (int group = 0; group < 4; group++) begin
        code_bits += 32'(code.comp[comp].len[group]);
      end
    end
  end

  a_cost_sum :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) done |-> 32'(cost) == code_bits)
  else $error("%m: cost %0d is not the sum of the header and group lengths", cost);

  // The held neighbours are kept in pixel form, residuals one bit narrower
  // than a sample and mapped levels two bits narrower than a value, which
  // must lose nothing.
  function automatic logic fits_pixel(sch_smp_t value, int comp);
    return get_comp(set_comp('0, comp, value), comp) == value;
  endfunction

  function automatic logic fits_error(sch_smp_t error);
    return error == SmpW'($signed(error[SmpW-2:0]));
  endfunction

  function automatic logic fits_map(sch_level_t level);
    return map_signed(level) < ValW'(1 << (ValW - 2));
  endfunction

  logic narrow_ok0;
  logic narrow_ok1;
  logic map_ok0;
  logic map_ok1;

  always_comb begin
    narrow_ok0 = 1'b1;
    narrow_ok1 = 1'b1;
    map_ok0    = 1'b1;
    map_ok1    = 1'b1;
    for (int hyp = 0; hyp < 2; hyp++) begin
      for (int comp = 0; comp < 3; comp++) begin
        narrow_ok0 &= fits_pixel(line0_a[hyp][comp], comp);
        for (int column = 0; column < 2; column++) begin
          narrow_ok0 &= fits_pixel(rec0_next[hyp][comp][column], comp);
          narrow_ok0 &= fits_error(error0_next[hyp][comp][column]);
          narrow_ok1 &= fits_pixel(rec1_next[hyp][comp][column], comp);
          narrow_ok1 &= fits_error(error1_next[hyp][comp][column]);
          map_ok0 &= fits_map(step0_level[hyp][comp][column]);
          map_ok1 &= fits_map(step1_level[hyp][comp][column]);
        end
      end
    end
  end

  a_narrow_line0 :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) line0_active |-> narrow_ok0)
  else $error("%m: a line 0 sample or residual does not fit its register");

  a_narrow_line1 :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) line1_active |-> narrow_ok1)
  else $error("%m: a line 1 sample or residual does not fit its register");

  a_map_line0 :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) measure0 |-> map_ok0)
  else $error("%m: a line 0 mapped level does not fit its register");

  a_map_line1 :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) measure1 |-> map_ok1)
  else $error("%m: a line 1 mapped level does not fit its register");

  // ===========================================================================
  // Step state
  // ===========================================================================

  // The step registers are loaded a clock ahead and must match a decode of
  // the offsets in the clock they are used.
  logic [1:0] line0_step_decoded;
  logic [1:0] line1_step_decoded;
  logic       first_copies_ok;

  assign line0_step_decoded = at[1] ? 2'd1 : at[2] ? 2'd2 : at[3] ? 2'd3 : 2'd0;
  assign line1_step_decoded = at[2] ? 2'd1 : at[3] ? 2'd2 : at[4] ? 2'd3 : 2'd0;

  always_comb begin
    first_copies_ok = 1'b1;
    for (int hyp = 0; hyp < 2; hyp++) begin
      for (int comp = 0; comp < 3; comp++) begin
        first_copies_ok &= line0_first[hyp][comp] == (line0_step_decoded == '0);
        first_copies_ok &= line1_first[hyp][comp] == (line1_step_decoded == '0);
      end
    end
  end

  a_step_state :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) line0_active == |at[3:0] && line1_active == |at[4:1] && line0_step == line0_step_decoded &&
      line1_step == line1_step_decoded && measure0 == |at[4:1] && measure1 == |at[5:2])
  else $error("%m: step state out of line with the offsets");

  a_first_copies :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) first_copies_ok)
  else $error("%m: a first-step select copy out of line with the offsets");

endmodule
