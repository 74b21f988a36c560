// =============================================================================
// sch_dec_recon_wave_bind.sv : attaches the wavefront checker
// =============================================================================

bind sch_dec_recon_wave sch_dec_recon_wave_chk u_sch_dec_recon_wave_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .pre_take  (pre_take),
    .pre_dpcm  (pre.mode == sch_pkg::ModeDpcm),
    .pre_shift (pre.shift),
    .l0_valid  (l0_valid),
    .l0_pair   (l0_pair),
    .l0        (l0),
    .l0_left   (l0_left),
    .l0_out    (l0_out),
    .l1_valid  (l1_valid),
    .l1        (l1),
    .l1_left   (l1_left),
    .l1_up_left(l1_up_left),
    .l1_out    (l1_out)
);
