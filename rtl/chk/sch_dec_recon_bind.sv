// =============================================================================
// sch_dec_recon_bind.sv : checker bind of the reconstruction
// =============================================================================

bind sch_dec_recon sch_dec_recon_chk #(
    .SCH_HAS_BP(SCH_HAS_BP)
) u_sch_dec_recon_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .depth10       (depth10),
    .blk_valid     (blk.valid),
    .blk_ready     (blk.ready),
    .blk_mode      (blk.code.mode),
    .pix_valid     (pix.valid),
    .pix_ready     (pix.ready),
    .pix_tag       (pix.tag),
    .pix_pix       (pix.pix),
    .rec_valid     (rec.valid),
    .rec_tag       (rec.tag),
    .rec_mode      (rec.mode),
    .rec_qp        (rec.qp),
    .rec_pix       (rec.pix),
    .bp_unsupported(ctl.bp_unsupported)
);
