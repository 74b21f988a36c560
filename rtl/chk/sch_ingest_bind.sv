// =============================================================================
// sch_ingest_bind.sv : checker bindings of ingest
// =============================================================================

bind sch_ingest sch_ingest_chk u_sch_ingest_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .tvalid         (s_axis.tvalid),
    .tready         (s_axis.tready),
    .tuser          (s_axis.tuser),
    .enc_en         (ctl.enc_en),
    .sof_allow      (ctl.sof_allow),
    .sof_take       (ctl.sof_take),
    .in_drop        (ctl.in_drop),
    .line_short     (ctl.line_short),
    .line_long      (ctl.line_long),
    .sof_early      (ctl.sof_early),
    .cfg_refused    (ctl.cfg_refused),
    .partial_refused(ctl.partial_refused),
    .blk_valid      (blk.valid),
    .blk_ready      (blk.ready),
    .blk_tag        (blk.tag),
    .blk_pix        (blk.pix),
    .blk_two        (blk.two),
    .blk_qp         (blk.qp)
);

bind sch_ingest_frame sch_ingest_frame_chk u_sch_ingest_frame_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(s_axis.tvalid),
    .tready(tready),
    .tuser(s_axis.tuser),
    .enc_en(ctl.enc_en),
    .idle_like(idle_like),
    .generating(state == Pad || state == Fill || pad_load),
    .padding_or_filling(state == Pad || state == Fill),
    .held_valid(held_valid),
    .held_pop(held_pop),
    .beat_valid(beat_valid),
    .stall(stall),
    .beat_count(beat_count),
    .line_beats_last(raster.line_beats_last),
    .events({
      drop_now,
      short_now,
      long_now,
      early_now,
      starting && refuse_config,
      starting && refuse_partial
    })
);

bind sch_ingest_lbuf sch_ingest_lbuf_chk u_sch_ingest_lbuf_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .write_fire   (write_fire),
    .read_enable  (read_enable),
    .read_slot    (read_slot),
    .stall        (stall),
    .word_done    (word_done),
    .pending_valid(pending_valid),
    .occupancy    (occupancy)
);

bind sch_ingest_blocks sch_ingest_blocks_chk u_sch_ingest_blocks_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .active       (active),
    .second_line  (second_line),
    .issue_first  (issue_first),
    .issue_second (issue_second),
    .block_valid  (block_valid),
    .fifo_in_ready(fifo_in_ready),
    .write_ptr    (write_ptr),
    .line1_ptr    (line1_ptr),
    .free_ptr     (free_ptr)
);
