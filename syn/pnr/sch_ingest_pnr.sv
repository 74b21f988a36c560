// =============================================================================
// sch_ingest_pnr.sv : pixel ingest with flat ports for layout
// =============================================================================

module sch_ingest_pnr
  import sch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pixel stream in
    input  logic [ BeatW-1:0] s_axis_tdata,
    input  logic [TuserW-1:0] s_axis_tuser,
    input  logic              s_axis_tvalid,
    output logic              s_axis_tready,

    // Frame control
    input  logic ctl_enc_en,
    input  logic ctl_sof_allow,
    input  logic ctl_cfg_ok,
    input  logic ctl_partial_ok,
    output logic ctl_sof_take,
    output logic ctl_sof_pending,
    output logic ctl_in_drop,
    output logic ctl_line_short,
    output logic ctl_line_long,
    output logic ctl_sof_early,
    output logic ctl_cfg_refused,
    output logic ctl_partial_refused,

    // Committed format
    input sch_fmt_t                                   cfg_fmt,
    input sch_win_t                                   cfg_win,
    input sch_qpt_t [QpTableEntries-1:0]              cfg_qpt,
    input logic     [ LambdaEntries-1:0][LambdaW-1:0] cfg_lambda,

    // Blocks out
    output logic               blk_valid,
    input  logic               blk_ready,
    output sch_tag_t           blk_tag,
    output sch_blk_t           blk_pix,
    output logic               blk_two,
    output logic     [QpW-1:0] blk_qp
);

  sch_axis_if s_axis (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_ctl_if ctl ();
  sch_cfg_if cfg ();
  sch_blk_if blk (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Pixel stream in
  assign s_axis.tdata        = s_axis_tdata;
  assign s_axis.tuser        = s_axis_tuser;
  assign s_axis.tvalid       = s_axis_tvalid;
  assign s_axis_tready       = s_axis.tready;

  // Frame control
  assign ctl.enc_en          = ctl_enc_en;
  assign ctl.sof_allow       = ctl_sof_allow;
  assign ctl.cfg_ok          = ctl_cfg_ok;
  assign ctl.partial_ok      = ctl_partial_ok;
  assign ctl_sof_take        = ctl.sof_take;
  assign ctl_sof_pending     = ctl.sof_pending;
  assign ctl_in_drop         = ctl.in_drop;
  assign ctl_line_short      = ctl.line_short;
  assign ctl_line_long       = ctl.line_long;
  assign ctl_sof_early       = ctl.sof_early;
  assign ctl_cfg_refused     = ctl.cfg_refused;
  assign ctl_partial_refused = ctl.partial_refused;

  // Committed format
  assign cfg.fmt             = cfg_fmt;
  assign cfg.win             = cfg_win;
  assign cfg.qpt             = cfg_qpt;
  assign cfg.lambda          = cfg_lambda;

  // Blocks out
  assign blk_valid           = blk.valid;
  assign blk.ready           = blk_ready;
  assign blk_tag             = blk.tag;
  assign blk_pix             = blk.pix;
  assign blk_two             = blk.two;
  assign blk_qp              = blk.qp;

  sch_ingest u_unit (
      .clk   (clk),
      .rst_n (rst_n),
      .s_axis(s_axis.dst),
      .ctl   (ctl.ingest),
      .cfg   (cfg.dst),
      .blk   (blk.src)
  );

endmodule
