// =============================================================================
// sch_ev_mp_pnr.sv : midpoint and two-color evaluator with flat ports
// =============================================================================

module sch_ev_mp_pnr
  import sch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Block in
    input  logic               blk_valid,
    output logic               blk_ready,
    input  sch_tag_t           blk_tag,
    input  sch_blk_t           blk_pix,
    input  logic               blk_two,
    input  logic     [QpW-1:0] blk_qp,

    // Committed format
    input sch_fmt_t                                   cfg_fmt,
    input sch_win_t                                   cfg_win,
    input sch_qpt_t [QpTableEntries-1:0]              cfg_qpt,
    input logic     [ LambdaEntries-1:0][LambdaW-1:0] cfg_lambda,

    // Midpoint candidate
    output logic                  mid_valid,
    input  logic                  mid_ready,
    input  logic                  mid_retire,
    output sch_tag_t              mid_tag,
    output logic      [  QpW-1:0] mid_qp,
    output logic                  mid_offered,
    output logic      [DistW-1:0] mid_distortion,
    output logic      [CostW-1:0] mid_cost,
    output sch_code_t             mid_code,
    output sch_blk_t              mid_recon,

    // Two-color candidate
    output logic                  two_valid,
    input  logic                  two_ready,
    input  logic                  two_retire,
    output sch_tag_t              two_tag,
    output logic      [  QpW-1:0] two_qp,
    output logic                  two_offered,
    output logic      [DistW-1:0] two_distortion,
    output logic      [CostW-1:0] two_cost,
    output sch_code_t             two_code,
    output sch_blk_t              two_recon
);

  sch_blk_if blk (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if cfg ();
  sch_cand_if mid (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cand_if two (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Block in
  assign blk.valid      = blk_valid;
  assign blk_ready      = blk.ready;
  assign blk.tag        = blk_tag;
  assign blk.pix        = blk_pix;
  assign blk.two        = blk_two;
  assign blk.qp         = blk_qp;

  // Committed format
  assign cfg.fmt        = cfg_fmt;
  assign cfg.win        = cfg_win;
  assign cfg.qpt        = cfg_qpt;
  assign cfg.lambda     = cfg_lambda;

  // Midpoint candidate
  assign mid_valid      = mid.valid;
  assign mid.ready      = mid_ready;
  assign mid.retire     = mid_retire;
  assign mid_tag        = mid.tag;
  assign mid_qp         = mid.qp;
  assign mid_offered    = mid.offered;
  assign mid_distortion = mid.distortion;
  assign mid_cost       = mid.cost;
  assign mid_code       = mid.code;
  assign mid_recon      = mid.recon;

  // Two-color candidate
  assign two_valid      = two.valid;
  assign two.ready      = two_ready;
  assign two.retire     = two_retire;
  assign two_tag        = two.tag;
  assign two_qp         = two.qp;
  assign two_offered    = two.offered;
  assign two_distortion = two.distortion;
  assign two_cost       = two.cost;
  assign two_code       = two.code;
  assign two_recon      = two.recon;

  sch_ev_mp u_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .blk  (blk.dst),
      .cfg  (cfg.dst),
      .mid  (mid.src),
      .two  (two.src)
  );

endmodule
