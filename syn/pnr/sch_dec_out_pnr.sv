// =============================================================================
// sch_dec_out_pnr.sv : decoder output stage with flat ports for layout
// =============================================================================

module sch_dec_out_pnr
  import sch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Reconstructed blocks in
    input  logic     pix_valid,
    output logic     pix_ready,
    input  sch_tag_t pix_tag,
    input  sch_blk_t pix_pix,

    // Committed format
    input sch_fmt_t                                   cfg_fmt,
    input sch_win_t                                   cfg_win,
    input sch_qpt_t [QpTableEntries-1:0]              cfg_qpt,
    input logic     [ LambdaEntries-1:0][LambdaW-1:0] cfg_lambda,

    // Status
    output logic ctl_dec_frame_done,

    // Pixel stream out
    output logic [ BeatW-1:0] m_axis_tdata,
    output logic [TuserW-1:0] m_axis_tuser,
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready
);

  sch_pix_if pix (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if cfg ();
  sch_ctl_if ctl ();
  sch_axis_if m_axis (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Reconstructed blocks in
  assign pix.valid          = pix_valid;
  assign pix_ready          = pix.ready;
  assign pix.tag            = pix_tag;
  assign pix.pix            = pix_pix;

  // Committed format
  assign cfg.fmt            = cfg_fmt;
  assign cfg.win            = cfg_win;
  assign cfg.qpt            = cfg_qpt;
  assign cfg.lambda         = cfg_lambda;

  // Status
  assign ctl_dec_frame_done = ctl.dec_frame_done;

  // Pixel stream out
  assign m_axis_tdata       = m_axis.tdata;
  assign m_axis_tuser       = m_axis.tuser;
  assign m_axis_tvalid      = m_axis.tvalid;
  assign m_axis.tready      = m_axis_tready;

  sch_dec_out u_unit (
      .clk   (clk),
      .rst_n (rst_n),
      .pix   (pix.dst),
      .cfg   (cfg.dst),
      .ctl   (ctl.dout),
      .m_axis(m_axis.src)
  );

endmodule
