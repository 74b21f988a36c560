// =============================================================================
// sch_ev_dpcm_bind.sv : attaches the DPCM evaluator checker
// =============================================================================

bind sch_ev_dpcm sch_ev_dpcm_chk u_sch_ev_dpcm_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .depth10        (depth10),
    .nbr_valid      (nbr.valid),
    .nbr_ready      (nbr.ready),
    .nbr_tag        (nbr.tag),
    .nbr_pix        (nbr.pix),
    .nbr_qp         (nbr.qp),
    .nbr_pred       (nbr.pred),
    .nbr_above_valid(nbr.above_valid),
    .nbr_k          (nbr.k),
    .launch         (loop.launch),
    .held           (loop.held),
    .at             (at[5:1]),
    .done           (loop.done),
    .cost           (loop.cost),
    .distortion     (loop.distortion),
    .code           (loop.code),
    .recon          (loop.recon),
    .step0_seg_first(step0_seg_first),
    .step1_seg_first(step1_seg_first),
    .step0_level    (step0_level),
    .step1_level    (step1_level),
    .step0_shift    (step0_shift),
    .step0_src      (step0_src),
    .step0_rec      (step0_rec),
    .step1_shift    (step1_shift),
    .step1_src      (step1_src),
    .step1_rec      (step1_rec)
);
