// =============================================================================
// sch_regs_bind.sv : attaches the register block checker
// =============================================================================

bind sch_regs sch_regs_chk u_sch_regs_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel           (apb.psel),
    .penable        (apb.penable),
    .pwrite         (apb.pwrite),
    .pready         (apb.pready),
    .prdata         (apb.prdata),
    .pslverr        (apb.pslverr),
    .enc_en         (ctl.enc_en),
    .sof_allow      (ctl.sof_allow),
    .cfg_ok         (ctl.cfg_ok),
    .sof_take       (ctl.sof_take),
    .enc_frame_done (ctl.enc_frame_done),
    .dec_start_allow(ctl.dec_start_allow),
    .dec_frame_start(ctl.dec_frame_start),
    .dec_frame_done (ctl.dec_frame_done),
    .irq            (irq),
    .enc_busy       (u_ctl.enc_busy),
    .dec_busy       (u_ctl.dec_busy),
    .fmt_hold       (u_ctl.fmt_hold),
    .format_change  (u_ctl.format_change),
    .take_accepted  (u_ctl.take_accepted),
    .settled        (settled),
    .dec_en         (dec_en),
    .enc_fmt        (enc_cfg.fmt),
    .enc_win        (enc_cfg.win),
    .dec_fmt        (dec_cfg.fmt)
);
