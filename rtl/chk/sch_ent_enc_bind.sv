// =============================================================================
// sch_ent_enc_bind.sv : attaches the block coder checker
// =============================================================================

bind sch_ent_enc sch_ent_enc_chk #(
    .SCH_HAS_10BIT(SCH_HAS_10BIT)
) u_sch_ent_enc_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .fmt_depth10    (cfg.fmt.depth10),
    .fmt_bpp        (cfg.fmt.bpp),
    .code_valid     (code.valid),
    .code_ready     (code.ready),
    .code_tag       (code.tag),
    .code_qp        (code.qp),
    .code_cost      (code.cost),
    .code_code      (code.code),
    .advance        (advance),
    .step_index     (step_index),
    .block_hdr_len  (block_code.hdr_len),
    .block_group_len({block_code.comp[2].len, block_code.comp[1].len, block_code.comp[0].len}),
    .hdr_len_next   (hdr_len_next),
    .group_len_next (group_len_next),
    .step_valid     (step.valid),
    .step_ready     (step.ready),
    .step_tag       (step.tag),
    .step_step      (step.step),
    .step_hdr       (step.hdr),
    .step_hdr_len   (step.hdr_len),
    .step_data      (step.data),
    .step_len       (step.len)
);
