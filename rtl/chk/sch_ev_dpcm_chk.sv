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
    input logic                    held,
    input logic       [       5:1] at,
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
    input sch_smp_t                step1_rec      [2][3][2]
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
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> held)
  else $error("%m: launch without a waiting block");

  a_launch_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) launch |=> !launch [* 3])
  else $error("%m: launches closer than four clocks");

  a_done_offset :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> ##7 done)
  else $error("%m: no result six clocks after launch");

  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !$isunknown(
      {cost, distortion, code, recon}
  ))
  else $error("%m: unknown result");

  // ===========================================================================
  // Neighbourhood contract
  // ===========================================================================

  a_above_valid :
  assert property (@(posedge clk) disable iff (!rst_n) nbr_valid |->
      nbr_above_valid == (nbr_tag.row != '0))
  else $error("%m: above_valid %0d in block row %0d", nbr_above_valid, nbr_tag.row);

  a_predictor :
  assert property (@(posedge clk) disable iff (!rst_n) nbr_valid |->
      nbr_pred inside {[3'd1 : 3'd7]} && (nbr_above_valid || nbr_pred == 3'd1))
  else $error("%m: predictor %0d", nbr_pred);

  a_qp_range :
  assert property (@(posedge clk) disable iff (!rst_n) nbr_valid |-> nbr_qp <= qp_max(depth10))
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
  assert property (@(posedge clk) disable iff (!rst_n) |at[4:1] |-> bound_ok0)
  else $error("%m: line 0 sample beyond the DPCM error bound");

  a_bound_line1 :
  assert property (@(posedge clk) disable iff (!rst_n) |at[5:2] |-> bound_ok1)
  else $error("%m: line 1 sample beyond the DPCM error bound");

  // Without a left neighbour both hypotheses are the same block.
  a_hypotheses_agree0 :
  assert property (@(posedge clk) disable iff (!rst_n) |at[4:1] && step0_seg_first |->
      step0_rec[0] == step0_rec[1] && step0_level[0] == step0_level[1])
  else $error("%m: hypotheses differ on line 0 at a segment start");

  a_hypotheses_agree1 :
  assert property (@(posedge clk) disable iff (!rst_n) |at[5:2] && step1_seg_first |->
      step1_rec[0] == step1_rec[1] && step1_level[0] == step1_level[1])
  else $error("%m: hypotheses differ on line 1 at a segment start");

  a_cost_sum :
  assert property (@(posedge clk) disable iff (!rst_n) done |->
      32'(cost) == 32'(code.hdr_len) + 32'(code.comp[0].len[0]) + 32'(code.comp[0].len[1]) +
      32'(code.comp[0].len[2]) + 32'(code.comp[0].len[3]) + 32'(code.comp[1].len[0]) +
      32'(code.comp[1].len[1]) + 32'(code.comp[1].len[2]) + 32'(code.comp[1].len[3]) +
      32'(code.comp[2].len[0]) + 32'(code.comp[2].len[1]) + 32'(code.comp[2].len[2]) +
      32'(code.comp[2].len[3]))
  else $error("%m: cost %0d is not the sum of the header and group lengths", cost);

endmodule
