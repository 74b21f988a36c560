// =============================================================================
// sch_regs.sv : routed register block behind the RTL ports
// =============================================================================

module sch_regs
  import sch_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter bit SCH_HAS_BP    = 1'b1
) (
    input  logic            clk,
    input  logic            rst_n,
           sch_apb_if.slave apb,
           sch_cfg_if.src   enc_cfg,
           sch_cfg_if.src   dec_cfg,
           sch_ctl_if.regs  ctl,
    output logic            irq
);

  // The netlist was laid out with the default parameters only.
  if (!SCH_HAS_10BIT || !SCH_HAS_BP) begin : g_bad_build
    $fatal(1, "sch_regs: the routed netlist holds only the default build");
  end

  sch_regs_pnr u_layout (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_paddr          (apb.paddr),
      .apb_psel           (apb.psel),
      .apb_penable        (apb.penable),
      .apb_pwrite         (apb.pwrite),
      .apb_pwdata         (apb.pwdata),
      .apb_pstrb          (apb.pstrb),
      .apb_pprot          (apb.pprot),
      .apb_pready         (apb.pready),
      .apb_prdata         (apb.prdata),
      .apb_pslverr        (apb.pslverr),
      .enc_cfg_fmt        (enc_cfg.fmt),
      .enc_cfg_win        (enc_cfg.win),
      .enc_cfg_qpt        (enc_cfg.qpt),
      .enc_cfg_lambda     (enc_cfg.lambda),
      .dec_cfg_fmt        (dec_cfg.fmt),
      .dec_cfg_win        (dec_cfg.win),
      .dec_cfg_qpt        (dec_cfg.qpt),
      .dec_cfg_lambda     (dec_cfg.lambda),
      .ctl_enc_en         (ctl.enc_en),
      .ctl_sof_allow      (ctl.sof_allow),
      .ctl_cfg_ok         (ctl.cfg_ok),
      .ctl_partial_ok     (ctl.partial_ok),
      .ctl_sof_take       (ctl.sof_take),
      .ctl_sof_pending    (ctl.sof_pending),
      .ctl_in_drop        (ctl.in_drop),
      .ctl_line_short     (ctl.line_short),
      .ctl_line_long      (ctl.line_long),
      .ctl_sof_early      (ctl.sof_early),
      .ctl_cfg_refused    (ctl.cfg_refused),
      .ctl_partial_refused(ctl.partial_refused),
      .ctl_enc_frame_done (ctl.enc_frame_done),
      .ctl_axi_wr_err     (ctl.axi_wr_err),
      .ctl_axi_rd_err     (ctl.axi_rd_err),
      .ctl_dec_wait       (ctl.dec_wait),
      .ctl_dec_start_allow(ctl.dec_start_allow),
      .ctl_dec_frame_start(ctl.dec_frame_start),
      .ctl_parse_overrun  (ctl.parse_overrun),
      .ctl_bp_unsupported (ctl.bp_unsupported),
      .ctl_dec_frame_done (ctl.dec_frame_done),
      .irq                (irq)
  );

endmodule
