// =============================================================================
// sch_ev_bp_bind.sv : checker binding of the block-prediction evaluator
// =============================================================================

bind sch_ev_bp sch_ev_bp_chk #(
    .KEY_W(KeyW)
) u_sch_ev_bp_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .nbr_valid      (nbr.valid),
    .nbr_ready      (nbr.ready),
    .nbr_tag        (nbr.tag),
    .nbr_pix        (nbr.pix),
    .nbr_qp         (nbr.qp),
    .nbr_above_valid(nbr.above_valid),
    .nbr_k          (nbr.k),
    .in_fill        (in_fill),
    .best_done      (best_done),
    .best_key       (best_key),
    .err_valid      (q2_valid),
    .err_qp         (q2_qp),
    .err_value      (q2_error),
    .cand_valid     (cand.valid),
    .cand_ready     (cand.ready),
    .cand_tag       (cand.tag),
    .cand_qp        (cand.qp),
    .cand_offered   (cand.offered),
    .cand_distortion(cand.distortion),
    .cand_cost_bits (cand.cost),
    .cand_code      (out_code),
    .cand_recon     (out_recon)
);
