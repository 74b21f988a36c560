// =============================================================================
// sch_ev_mp_bind.sv : checker binding of the midpoint evaluator
// =============================================================================

bind sch_ev_mp sch_ev_mp_chk u_sch_ev_mp_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .blk_valid     (blk.valid),
    .blk_ready     (blk.ready),
    .blk_tag       (blk.tag),
    .in_fill       (in_fill),
    .out_load      (out_load),
    .out_rate      (out_rate),
    .out_pix       (out_pix),
    .mid_valid     (mid.valid),
    .mid_ready     (mid.ready),
    .mid_tag       (mid.tag),
    .mid_qp        (mid.qp),
    .mid_offered   (mid.offered),
    .mid_distortion(mid.distortion),
    .mid_cost_bits (mid.cost),
    .mid_code      (mid_code_out),
    .mid_recon     (mid_recon_out),
    .two_valid     (two.valid),
    .two_ready     (two.ready),
    .two_tag       (two.tag),
    .two_qp        (two.qp),
    .two_offered   (two.offered),
    .two_distortion(two.distortion),
    .two_cost_bits (two.cost),
    .two_code      (two_code_out),
    .two_recon     (out_pix)
);
