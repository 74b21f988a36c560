// =============================================================================
// sch_regs_pnr.sv : register block with flat ports for layout
// =============================================================================

module sch_regs_pnr
  import sch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [11:0] apb_paddr,
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic        apb_pready,
    output logic [31:0] apb_prdata,
    output logic        apb_pslverr,

    // Committed formats
    output sch_fmt_t                                   enc_cfg_fmt,
    output sch_win_t                                   enc_cfg_win,
    output sch_qpt_t [QpTableEntries-1:0]              enc_cfg_qpt,
    output logic     [ LambdaEntries-1:0][LambdaW-1:0] enc_cfg_lambda,
    output sch_fmt_t                                   dec_cfg_fmt,
    output sch_win_t                                   dec_cfg_win,
    output sch_qpt_t [QpTableEntries-1:0]              dec_cfg_qpt,
    output logic     [ LambdaEntries-1:0][LambdaW-1:0] dec_cfg_lambda,

    // Control and status
    output logic ctl_enc_en,
    output logic ctl_sof_allow,
    output logic ctl_cfg_ok,
    output logic ctl_partial_ok,
    input  logic ctl_sof_take,
    input  logic ctl_sof_pending,
    input  logic ctl_in_drop,
    input  logic ctl_line_short,
    input  logic ctl_line_long,
    input  logic ctl_sof_early,
    input  logic ctl_cfg_refused,
    input  logic ctl_partial_refused,
    input  logic ctl_enc_frame_done,
    input  logic ctl_axi_wr_err,
    input  logic ctl_axi_rd_err,
    input  logic ctl_dec_wait,
    output logic ctl_dec_start_allow,
    input  logic ctl_dec_frame_start,
    input  logic ctl_parse_overrun,
    input  logic ctl_bp_unsupported,
    input  logic ctl_dec_frame_done,

    output logic irq
);

  sch_apb_if apb (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if enc_cfg ();
  sch_cfg_if dec_cfg ();
  sch_ctl_if ctl ();

  // APB4 slave
  assign apb.paddr           = apb_paddr;
  assign apb.psel            = apb_psel;
  assign apb.penable         = apb_penable;
  assign apb.pwrite          = apb_pwrite;
  assign apb.pwdata          = apb_pwdata;
  assign apb.pstrb           = apb_pstrb;
  assign apb.pprot           = apb_pprot;
  assign apb_pready          = apb.pready;
  assign apb_prdata          = apb.prdata;
  assign apb_pslverr         = apb.pslverr;

  // Committed formats
  assign enc_cfg_fmt         = enc_cfg.fmt;
  assign enc_cfg_win         = enc_cfg.win;
  assign enc_cfg_qpt         = enc_cfg.qpt;
  assign enc_cfg_lambda      = enc_cfg.lambda;
  assign dec_cfg_fmt         = dec_cfg.fmt;
  assign dec_cfg_win         = dec_cfg.win;
  assign dec_cfg_qpt         = dec_cfg.qpt;
  assign dec_cfg_lambda      = dec_cfg.lambda;

  // Control and status
  assign ctl_enc_en          = ctl.enc_en;
  assign ctl_sof_allow       = ctl.sof_allow;
  assign ctl_cfg_ok          = ctl.cfg_ok;
  assign ctl_partial_ok      = ctl.partial_ok;
  assign ctl.sof_take        = ctl_sof_take;
  assign ctl.sof_pending     = ctl_sof_pending;
  assign ctl.in_drop         = ctl_in_drop;
  assign ctl.line_short      = ctl_line_short;
  assign ctl.line_long       = ctl_line_long;
  assign ctl.sof_early       = ctl_sof_early;
  assign ctl.cfg_refused     = ctl_cfg_refused;
  assign ctl.partial_refused = ctl_partial_refused;
  assign ctl.enc_frame_done  = ctl_enc_frame_done;
  assign ctl.axi_wr_err      = ctl_axi_wr_err;
  assign ctl.axi_rd_err      = ctl_axi_rd_err;
  assign ctl.dec_wait        = ctl_dec_wait;
  assign ctl_dec_start_allow = ctl.dec_start_allow;
  assign ctl.dec_frame_start = ctl_dec_frame_start;
  assign ctl.parse_overrun   = ctl_parse_overrun;
  assign ctl.bp_unsupported  = ctl_bp_unsupported;
  assign ctl.dec_frame_done  = ctl_dec_frame_done;

  sch_regs u_unit (
      .clk    (clk),
      .rst_n  (rst_n),
      .apb    (apb.slave),
      .enc_cfg(enc_cfg.src),
      .dec_cfg(dec_cfg.src),
      .ctl    (ctl.regs),
      .irq    (irq)
  );

endmodule
