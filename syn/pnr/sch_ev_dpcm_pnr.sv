// =============================================================================
// sch_ev_dpcm_pnr.sv : DPCM evaluator with flat ports for layout
// =============================================================================

module sch_ev_dpcm_pnr
  import sch_pkg::*;
  import sch_pred_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Blocks and neighbours in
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

    // DPCM loop
    output logic                       loop_held,
    output sch_tag_t                   loop_tag,
    input  logic                       loop_launch,
    input  logic                       loop_last_dpcm,
    input  sch_ycc_t  [      1:0][1:0] loop_w_left,
    output logic                       loop_done,
    output logic      [CostW-1:0]      loop_cost,
    output logic      [DistW-1:0]      loop_distortion,
    output sch_code_t                  loop_code,
    output sch_blk_t                   loop_recon
);

  sch_nbr_if nbr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if cfg ();
  sch_loop_if loop (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Blocks and neighbours in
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

  // DPCM loop
  assign loop_held       = loop.held;
  assign loop_tag        = loop.tag;
  assign loop.launch     = loop_launch;
  assign loop.last_dpcm  = loop_last_dpcm;
  assign loop.w_left     = loop_w_left;
  assign loop_done       = loop.done;
  assign loop_cost       = loop.cost;
  assign loop_distortion = loop.distortion;
  assign loop_code       = loop.code;
  assign loop_recon      = loop.recon;

  sch_ev_dpcm u_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .nbr  (nbr.dst),
      .cfg  (cfg.dst),
      .loop (loop.dpcm)
  );

endmodule
