// =============================================================================
// sch_dec_recon_pnr.sv : decoder reconstruction with flat ports for layout
// =============================================================================

module sch_dec_recon_pnr
  import sch_pkg::*;
  import sch_dec_parse_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Parsed blocks in
    input  logic                    blk_valid,
    output logic                    blk_ready,
    input  sch_tag_t                blk_tag,
    input  logic        [  QpW-1:0] blk_qp,
    input  logic        [CostW-1:0] blk_cost,
    input  sch_code_t               blk_code,
    input  level_high_t             blk_high,

    // Committed format
    input sch_fmt_t                                   cfg_fmt,
    input sch_win_t                                   cfg_win,
    input sch_qpt_t [QpTableEntries-1:0]              cfg_qpt,
    input logic     [ LambdaEntries-1:0][LambdaW-1:0] cfg_lambda,

    // Status
    output logic ctl_bp_unsupported,

    // Reconstructed blocks out
    output logic     pix_valid,
    input  logic     pix_ready,
    output sch_tag_t pix_tag,
    output sch_blk_t pix_pix,

    // Reconstruction trace
    output logic                rec_valid,
    output sch_tag_t            rec_tag,
    output sch_mode_e           rec_mode,
    output logic      [QpW-1:0] rec_qp,
    output sch_blk_t            rec_pix
);

  sch_dblk_if blk (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if cfg ();
  sch_ctl_if ctl ();
  sch_pix_if pix (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_rec_if rec (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Parsed blocks in
  assign blk.valid          = blk_valid;
  assign blk_ready          = blk.ready;
  assign blk.tag            = blk_tag;
  assign blk.qp             = blk_qp;
  assign blk.cost           = blk_cost;
  assign blk.code           = blk_code;
  assign blk.high           = blk_high;

  // Committed format
  assign cfg.fmt            = cfg_fmt;
  assign cfg.win            = cfg_win;
  assign cfg.qpt            = cfg_qpt;
  assign cfg.lambda         = cfg_lambda;

  // Status
  assign ctl_bp_unsupported = ctl.bp_unsupported;

  // Reconstructed blocks out
  assign pix_valid          = pix.valid;
  assign pix.ready          = pix_ready;
  assign pix_tag            = pix.tag;
  assign pix_pix            = pix.pix;

  // Reconstruction trace
  assign rec_valid          = rec.valid;
  assign rec_tag            = rec.tag;
  assign rec_mode           = rec.mode;
  assign rec_qp             = rec.qp;
  assign rec_pix            = rec.pix;

  sch_dec_recon u_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .blk  (blk.dst),
      .cfg  (cfg.dst),
      .ctl  (ctl.drecon),
      .pix  (pix.src),
      .rec  (rec.src)
  );

endmodule
