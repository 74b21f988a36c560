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
    .write_go        (write_go),
    .write_slice     (write_item.slice),
    .write_slice_col (write_item.slice_col),
    .write_n         (write_item.n),
    .head_outstanding(head_outstanding),
    .fb_outstanding  (outstanding[fb.tag.slice_col]),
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
