// =============================================================================
// sch_dec_recon_bind.sv : checker binds of the reconstruction
// =============================================================================

bind sch_dec_recon sch_dec_recon_chk #(
    .SCH_HAS_BP(SCH_HAS_BP)
) u_sch_dec_recon_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .depth10       (depth10),
    .blk_valid     (blk.valid),
    .blk_ready     (blk.ready),
    .blk_tag       (blk.tag),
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

bind sch_dec_recon_above sch_dec_recon_above_chk #(
    .QueueCols(QueueCols),
    .CountW   (CountW),
    .AddrW    (sch_dec_recon_pkg::AboveAddrW),
    .Words    (sch_dec_recon_pkg::AboveWords)
) u_sch_dec_recon_above_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .frame_start(frame_start),
    .rd_active  (rd_active),
    .rd_line    (rd_line),
    .rd_issue   (rd_issue),
    .rd_written (rd_written),
    .q_alloc    (q_alloc),
    .q_count    (q_count),
    .pop        (pop),
    .out_load   (out_load),
    .wr_busy    (wr_busy),
    .ram_en     (ram_en),
    .ram_addr   (ram_addr),
    .leave      (leave),
    .aligned    (aligned)
);
