// =============================================================================
// sch_enc_nbr_bind.sv : attaches the neighbourhood store checker
// =============================================================================

bind sch_enc_nbr sch_enc_nbr_chk #(
    .SCH_HAS_BP(SCH_HAS_BP)
) u_sch_enc_nbr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .depth10         (depth10),
    .blk_valid       (blk.valid),
    .blk_ready       (blk.ready),
    .blk_tag         (blk.tag),
    .blk_pix         (blk.pix),
    .blk_two         (blk.two),
    .blk_qp          (blk.qp),
    .fb_valid        (fb.valid),
    .fb_slice        (fb.tag.slice),
    .fb_slice_col    (fb.tag.slice_col),
    .fb_n            (fb.tag.n),
    .read_go         (read_go),
    .read_column     (fetch_column),
    .read_offset     (fetch_offset),
    .write_go        (write_go),
    .write_column    (hold.column),
    .row_blocks      (row_blocks),
    .row_first_x     (row_first_x),
    .row_first_next  (row_first_next),
    .row_blocks_next (row_blocks_next),
    .head_outstanding(outstanding[blk.tag.slice_col]),
    .fb_outstanding  (outstanding[fb.tag.slice_col]),
    .in_flight       (in_flight),
    .forward_go      (forward_go),
    .pred_loaded     (u_pred.guess_valid),
    .pred_above      (pred_above),
    .valid           (pending),
    .ready           ({mp.ready, SCH_HAS_BP ? bp.ready : 1'b0, dpcm.ready, xform.ready}),
    .out_tag         (out_tag),
    .out_pix         (out_pix),
    .out_two         (out_two),
    .out_qp          (out_qp),
    .out_above_valid (out_above_valid),
    .out_above       (out_above),
    .out_pred        (out_pred),
    .out_k           (out_k)
);
