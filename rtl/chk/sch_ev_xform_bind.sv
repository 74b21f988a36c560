// =============================================================================
// sch_ev_xform_bind.sv : checker binding of the transform evaluator
// =============================================================================

bind sch_ev_xform sch_ev_xform_chk u_sch_ev_xform_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .depth10        (depth10),
    .nbr_valid      (nbr.valid),
    .nbr_ready      (nbr.ready),
    .nbr_tag        (nbr.tag),
    .in_fill        (in_fill),
    .pred_in        (pred_in),
    .flow           (flow),
    .s6_valid       (s6_valid),
    .s6_src         (s6_src),
    .recon_now      (recon_now),
    .cand_valid     (cand.valid),
    .cand_ready     (cand.ready),
    .cand_tag       (cand.tag),
    .cand_qp        (cand.qp),
    .cand_offered   (cand.offered),
    .cand_distortion(cand.distortion),
    .cand_cost      (cand.cost),
    .cand_code      (out_code),
    .cand_recon     (out_recon)
);
