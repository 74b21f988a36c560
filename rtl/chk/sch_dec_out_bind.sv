// =============================================================================
// sch_dec_out_bind.sv : checker bind of the raster output
// =============================================================================

bind sch_dec_out sch_dec_out_chk u_sch_dec_out_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .frame_w       (cfg.fmt.frame_w),
    .frame_h       (cfg.fmt.frame_h),
    .depth10       (depth10),
    .pix_valid     (pix.valid),
    .pix_ready     (pix.ready),
    .tdata         (m_axis.tdata),
    .tuser         (m_axis.tuser),
    .tvalid        (m_axis.tvalid),
    .tready        (m_axis.tready),
    .dec_frame_done(ctl.dec_frame_done),
    .write_grant   (write_grant),
    .write_room    (write_room),
    .read_grant    (read_grant),
    .read_ready    (read_ready)
);
