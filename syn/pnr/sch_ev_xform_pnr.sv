// =============================================================================
// sch_ev_xform_pnr.sv : transform evaluator with flat ports
// =============================================================================

module sch_ev_xform_pnr
  import sch_pkg::*;
  import sch_pred_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Block and neighbourhood in
    input  logic                                nbr_valid,
    output logic                                nbr_ready,
    input  sch_tag_t                            nbr_tag,
    input  sch_blk_t                            nbr_pix,
    input  logic                                nbr_two,
    input  logic      [QpW-1:0]                 nbr_qp,
    input  logic                                nbr_above_valid,
    input  sch_ycc_t  [    1:0][NbrWinCols-1:0] nbr_above,
    input  logic      [    2:0]                 nbr_pred,
    input  sch_kctx_t                           nbr_k,

    // Committed format
    input sch_fmt_t                                   cfg_fmt,
    input sch_win_t                                   cfg_win,
    input sch_qpt_t [QpTableEntries-1:0]              cfg_qpt,
    input logic     [ LambdaEntries-1:0][LambdaW-1:0] cfg_lambda,

    // Transform candidate
    output logic                  cand_valid,
    input  logic                  cand_ready,
    input  logic                  cand_retire,
    output sch_tag_t              cand_tag,
    output logic      [  QpW-1:0] cand_qp,
    output logic                  cand_offered,
    output logic      [DistW-1:0] cand_distortion,
    output logic      [CostW-1:0] cand_cost,
    output sch_code_t             cand_code,
    output sch_blk_t              cand_recon
);

  sch_nbr_if nbr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if cfg ();
  sch_cand_if cand (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Block and neighbourhood in
  assign nbr.valid       = nbr_valid;
  assign nbr_ready       = nbr.ready;
  assign nbr.tag         = nbr_tag;
  assign nbr.pix         = nbr_pix;
  assign nbr.two         = nbr_two;
  assign nbr.qp          = nbr_qp;
  assign nbr.above_valid = nbr_above_valid;
  assign nbr.above       = nbr_above;
  assign nbr.pred        = nbr_pred;
  assign nbr.k           = nbr_k;

  // Committed format
  assign cfg.fmt         = cfg_fmt;
  assign cfg.win         = cfg_win;
  assign cfg.qpt         = cfg_qpt;
  assign cfg.lambda      = cfg_lambda;

  // Transform candidate
  assign cand_valid      = cand.valid;
  assign cand.ready      = cand_ready;
  assign cand.retire     = cand_retire;
  assign cand_tag        = cand.tag;
  assign cand_qp         = cand.qp;
  assign cand_offered    = cand.offered;
  assign cand_distortion = cand.distortion;
  assign cand_cost       = cand.cost;
  assign cand_code       = cand.code;
  assign cand_recon      = cand.recon;

  sch_ev_xform u_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .nbr  (nbr.dst),
      .cfg  (cfg.dst),
      .cand (cand.src)
  );

endmodule
