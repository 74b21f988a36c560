// =============================================================================
// sch_decide_pnr.sv : mode decision and rate control with flat ports
// =============================================================================

module sch_decide_pnr
  import sch_pkg::*;
  import sch_pred_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Transform candidate
    input  logic                  xform_valid,
    output logic                  xform_ready,
    output logic                  xform_retire,
    input  sch_tag_t              xform_tag,
    input  logic      [  QpW-1:0] xform_qp,
    input  logic                  xform_offered,
    input  logic      [DistW-1:0] xform_distortion,
    input  logic      [CostW-1:0] xform_cost,
    input  sch_code_t             xform_code,
    input  sch_blk_t              xform_recon,

    // Block-prediction candidate
    input  logic                  bp_valid,
    output logic                  bp_ready,
    output logic                  bp_retire,
    input  sch_tag_t              bp_tag,
    input  logic      [  QpW-1:0] bp_qp,
    input  logic                  bp_offered,
    input  logic      [DistW-1:0] bp_distortion,
    input  logic      [CostW-1:0] bp_cost,
    input  sch_code_t             bp_code,
    input  sch_blk_t              bp_recon,

    // Midpoint candidate
    input  logic                  mid_valid,
    output logic                  mid_ready,
    output logic                  mid_retire,
    input  sch_tag_t              mid_tag,
    input  logic      [  QpW-1:0] mid_qp,
    input  logic                  mid_offered,
    input  logic      [DistW-1:0] mid_distortion,
    input  logic      [CostW-1:0] mid_cost,
    input  sch_code_t             mid_code,
    input  sch_blk_t              mid_recon,

    // Two-color candidate
    input  logic                  two_valid,
    output logic                  two_ready,
    output logic                  two_retire,
    input  sch_tag_t              two_tag,
    input  logic      [  QpW-1:0] two_qp,
    input  logic                  two_offered,
    input  logic      [DistW-1:0] two_distortion,
    input  logic      [CostW-1:0] two_cost,
    input  sch_code_t             two_code,
    input  sch_blk_t              two_recon,

    // DPCM loop
    input  logic                       loop_held,
    input  sch_tag_t                   loop_tag,
    output logic                       loop_launch,
    output logic                       loop_last_dpcm,
    output sch_ycc_t  [      1:0][1:0] loop_w_left,
    input  logic                       loop_done,
    input  logic      [CostW-1:0]      loop_cost,
    input  logic      [DistW-1:0]      loop_distortion,
    input  sch_code_t                  loop_code,
    input  sch_blk_t                   loop_recon,

    // Committed format
    input sch_fmt_t                                   cfg_fmt,
    input sch_win_t                                   cfg_win,
    input sch_qpt_t [QpTableEntries-1:0]              cfg_qpt,
    input logic     [ LambdaEntries-1:0][LambdaW-1:0] cfg_lambda,

    // Chosen code
    output logic                  code_valid,
    input  logic                  code_ready,
    output sch_tag_t              code_tag,
    output logic      [  QpW-1:0] code_qp,
    output logic      [CostW-1:0] code_cost,
    output sch_code_t             code_code,

    // Reconstruction
    output logic                rec_valid,
    output sch_tag_t            rec_tag,
    output sch_mode_e           rec_mode,
    output logic      [QpW-1:0] rec_qp,
    output sch_blk_t            rec_pix,

    // Feedback to the neighbour store
    output logic                fb_valid,
    output sch_tag_t            fb_tag,
    output sch_blk_t            fb_pix,
    output sch_kctx_t           fb_k,
    output logic      [QpW-1:0] fb_qp_ahead
);

  sch_cand_if xform (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cand_if bp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cand_if mid (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cand_if two (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_loop_if loop (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if cfg ();
  sch_code_if code (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_rec_if rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_fb_if fb (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Transform candidate
  assign xform.valid      = xform_valid;
  assign xform_ready      = xform.ready;
  assign xform_retire = xform.retire;
  assign xform.tag        = xform_tag;
  assign xform.qp         = xform_qp;
  assign xform.offered    = xform_offered;
  assign xform.distortion = xform_distortion;
  assign xform.cost       = xform_cost;
  assign xform.code       = xform_code;
  assign xform.recon      = xform_recon;

  // Block-prediction candidate
  assign bp.valid         = bp_valid;
  assign bp_ready         = bp.ready;
  assign bp_retire = bp.retire;
  assign bp.tag           = bp_tag;
  assign bp.qp            = bp_qp;
  assign bp.offered       = bp_offered;
  assign bp.distortion    = bp_distortion;
  assign bp.cost          = bp_cost;
  assign bp.code          = bp_code;
  assign bp.recon         = bp_recon;

  // Midpoint candidate
  assign mid.valid        = mid_valid;
  assign mid_ready        = mid.ready;
  assign mid_retire = mid.retire;
  assign mid.tag          = mid_tag;
  assign mid.qp           = mid_qp;
  assign mid.offered      = mid_offered;
  assign mid.distortion   = mid_distortion;
  assign mid.cost         = mid_cost;
  assign mid.code         = mid_code;
  assign mid.recon        = mid_recon;

  // Two-color candidate
  assign two.valid        = two_valid;
  assign two_ready        = two.ready;
  assign two_retire = two.retire;
  assign two.tag          = two_tag;
  assign two.qp           = two_qp;
  assign two.offered      = two_offered;
  assign two.distortion   = two_distortion;
  assign two.cost         = two_cost;
  assign two.code         = two_code;
  assign two.recon        = two_recon;

  // DPCM loop
  assign loop.held        = loop_held;
  assign loop.tag         = loop_tag;
  assign loop_launch      = loop.launch;
  assign loop_last_dpcm   = loop.last_dpcm;
  assign loop_w_left      = loop.w_left;
  assign loop.done        = loop_done;
  assign loop.cost        = loop_cost;
  assign loop.distortion  = loop_distortion;
  assign loop.code        = loop_code;
  assign loop.recon       = loop_recon;

  // Committed format
  assign cfg.fmt          = cfg_fmt;
  assign cfg.win          = cfg_win;
  assign cfg.qpt          = cfg_qpt;
  assign cfg.lambda       = cfg_lambda;

  // Chosen code
  assign code_valid       = code.valid;
  assign code.ready       = code_ready;
  assign code_tag         = code.tag;
  assign code_qp          = code.qp;
  assign code_cost        = code.cost;
  assign code_code        = code.code;

  // Reconstruction
  assign rec_valid        = rec.valid;
  assign rec_tag          = rec.tag;
  assign rec_mode         = rec.mode;
  assign rec_qp           = rec.qp;
  assign rec_pix          = rec.pix;

  // Feedback to the neighbour store
  assign fb_valid         = fb.valid;
  assign fb_tag           = fb.tag;
  assign fb_pix           = fb.pix;
  assign fb_k             = fb.k;
  assign fb_qp_ahead      = fb.qp_ahead;

  sch_decide u_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .xform(xform.dst),
      .bp   (bp.dst),
      .mid  (mid.dst),
      .two  (two.dst),
      .loop (loop.decide),
      .cfg  (cfg.dst),
      .code (code.src),
      .rec  (rec.src),
      .fb   (fb.src)
  );

endmodule
