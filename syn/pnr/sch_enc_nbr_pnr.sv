// =============================================================================
// sch_enc_nbr_pnr.sv : encoder neighbour store with flat ports for layout
// =============================================================================

module sch_enc_nbr_pnr
  import sch_pkg::*;
  import sch_pred_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Committed format
    input sch_fmt_t                                   cfg_fmt,
    input sch_win_t                                   cfg_win,
    input sch_qpt_t [QpTableEntries-1:0]              cfg_qpt,
    input logic     [ LambdaEntries-1:0][LambdaW-1:0] cfg_lambda,

    // Blocks in
    input  logic               blk_valid,
    output logic               blk_ready,
    input  sch_tag_t           blk_tag,
    input  sch_blk_t           blk_pix,
    input  logic               blk_two,
    input  logic     [QpW-1:0] blk_qp,

    // Decided blocks fed back
    input logic                fb_valid,
    input sch_tag_t            fb_tag,
    input sch_blk_t            fb_pix,
    input sch_kctx_t           fb_k,
    input logic      [QpW-1:0] fb_qp_ahead,

    // Transform evaluator
    output logic                                xform_valid,
    input  logic                                xform_ready,
    output sch_tag_t                            xform_tag,
    output sch_blk_t                            xform_pix,
    output logic                                xform_two,
    output logic      [QpW-1:0]                 xform_qp,
    output logic                                xform_above_valid,
    output sch_ycc_t  [    1:0][NbrWinCols-1:0] xform_above,
    output logic      [    2:0]                 xform_pred,
    output sch_kctx_t                           xform_k,

    // DPCM evaluator
    output logic                                dpcm_valid,
    input  logic                                dpcm_ready,
    output sch_tag_t                            dpcm_tag,
    output sch_blk_t                            dpcm_pix,
    output logic                                dpcm_two,
    output logic      [QpW-1:0]                 dpcm_qp,
    output logic                                dpcm_above_valid,
    output sch_ycc_t  [    1:0][NbrWinCols-1:0] dpcm_above,
    output logic      [    2:0]                 dpcm_pred,
    output sch_kctx_t                           dpcm_k,

    // Block-prediction evaluator
    output logic                                bp_valid,
    input  logic                                bp_ready,
    output sch_tag_t                            bp_tag,
    output sch_blk_t                            bp_pix,
    output logic                                bp_two,
    output logic      [QpW-1:0]                 bp_qp,
    output logic                                bp_above_valid,
    output sch_ycc_t  [    1:0][NbrWinCols-1:0] bp_above,
    output logic      [    2:0]                 bp_pred,
    output sch_kctx_t                           bp_k,

    // Midpoint evaluator
    output logic               mp_valid,
    input  logic               mp_ready,
    output sch_tag_t           mp_tag,
    output sch_blk_t           mp_pix,
    output logic               mp_two,
    output logic     [QpW-1:0] mp_qp
);

  sch_cfg_if cfg ();
  sch_blk_if blk (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_fb_if fb (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_nbr_if xform (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_nbr_if dpcm (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_nbr_if bp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_blk_if mp (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Committed format
  assign cfg.fmt           = cfg_fmt;
  assign cfg.win           = cfg_win;
  assign cfg.qpt           = cfg_qpt;
  assign cfg.lambda        = cfg_lambda;

  // Blocks in
  assign blk.valid         = blk_valid;
  assign blk_ready         = blk.ready;
  assign blk.tag           = blk_tag;
  assign blk.pix           = blk_pix;
  assign blk.two           = blk_two;
  assign blk.qp            = blk_qp;

  // Decided blocks fed back
  assign fb.valid          = fb_valid;
  assign fb.tag            = fb_tag;
  assign fb.pix            = fb_pix;
  assign fb.k              = fb_k;
  assign fb.qp_ahead       = fb_qp_ahead;

  // Transform evaluator
  assign xform_valid       = xform.valid;
  assign xform.ready       = xform_ready;
  assign xform_tag         = xform.tag;
  assign xform_pix         = xform.pix;
  assign xform_two         = xform.two;
  assign xform_qp          = xform.qp;
  assign xform_above_valid = xform.above_valid;
  assign xform_above       = xform.above;
  assign xform_pred        = xform.pred;
  assign xform_k           = xform.k;

  // DPCM evaluator
  assign dpcm_valid        = dpcm.valid;
  assign dpcm.ready        = dpcm_ready;
  assign dpcm_tag          = dpcm.tag;
  assign dpcm_pix          = dpcm.pix;
  assign dpcm_two          = dpcm.two;
  assign dpcm_qp           = dpcm.qp;
  assign dpcm_above_valid  = dpcm.above_valid;
  assign dpcm_above        = dpcm.above;
  assign dpcm_pred         = dpcm.pred;
  assign dpcm_k            = dpcm.k;

  // Block-prediction evaluator
  assign bp_valid          = bp.valid;
  assign bp.ready          = bp_ready;
  assign bp_tag            = bp.tag;
  assign bp_pix            = bp.pix;
  assign bp_two            = bp.two;
  assign bp_qp             = bp.qp;
  assign bp_above_valid    = bp.above_valid;
  assign bp_above          = bp.above;
  assign bp_pred           = bp.pred;
  assign bp_k              = bp.k;

  // Midpoint evaluator
  assign mp_valid          = mp.valid;
  assign mp.ready          = mp_ready;
  assign mp_tag            = mp.tag;
  assign mp_pix            = mp.pix;
  assign mp_two            = mp.two;
  assign mp_qp             = mp.qp;

  sch_enc_nbr u_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.dst),
      .blk  (blk.dst),
      .fb   (fb.dst),
      .xform(xform.src),
      .dpcm (dpcm.src),
      .bp   (bp.src),
      .mp   (mp.src)
  );

endmodule
