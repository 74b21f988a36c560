// =============================================================================
// sch_dec_parse_bind.sv : checker binds of the parser
// =============================================================================

bind sch_dec_parse sch_dec_parse_chk u_sch_dec_parse_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .slice_beats    (cfg.fmt.slice_beats),
    .spr            (cfg.fmt.spr),
    .slice_h        (cfg.fmt.slice_h),
    .frame_h        (cfg.fmt.frame_h),
    .qp_top         (frame.qp_max),
    .dec_start_allow(ctl.dec_start_allow),
    .dec_frame_start(ctl.dec_frame_start),
    .parse_overrun  (ctl.parse_overrun),
    .cmd_valid      (rd.cmd_valid),
    .cmd_ready      (rd.cmd_ready),
    .cmd_type       (rd.cmd_type),
    .cmd_slice      (rd.cmd_slice),
    .cmd_row        (rd.cmd_row),
    .cmd_beat       (rd.cmd_beat),
    .cmd_len        (rd.cmd_len),
    .cmd_tag        (rd.cmd_tag),
    .r_ready        (rd.r_ready),
    .blk_valid      (blk.valid),
    .blk_ready      (blk.ready),
    .blk_tag        (blk.tag),
    .blk_qp         (blk.qp),
    .blk_cost       (blk.cost),
    .blk_code       (blk.code),
    .blk_high       (blk.high)
);

bind sch_dec_parse sch_dec_parse_window_chk u_sch_dec_parse_window_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .window_shift   (frame.window_shift),
    .alloc          (u_fetch.alloc),
    .landed         (u_fetch.landed),
    .freed          (u_fetch.freed),
    .beat_take      (u_fetch.beat_take),
    .outstanding    (u_fetch.outstanding),
    .lookahead_bytes(u_buffer.bytes),
    .lookahead_busy (u_buffer.busy),
    .consume        (consume),
    .load_valid     (load_valid),
    .release_valid  (release_valid),
    .release_keep   (release_keep),
    .take_upcoming  (u_demux.take_upcoming),
    .load_skipped   (u_demux.load_upcoming && u_demux.back_kept),
    .load_col       (load_col),
    .load_line      (load_line),
    .load_drop      (load_drop),
    .back_col       (u_buffer.col[1]),
    .back_next_line (u_buffer.next_line[1]),
    .back_drop      (u_buffer.drop[1]),
    .back_pending   (u_buffer.pending && u_buffer.pending_buffer == 2'd1),
    .held_count     (u_fetch.held_count),
    .line_done      (u_fetch.line_done),
    .r_ready        (rd.r_ready)
);

bind sch_dec_parse_demux sch_dec_parse_step_chk u_sch_dec_parse_step_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .fire       (fire),
    .ctx        (current),
    .ctx_next   (step_next),
    .slots      (slots),
    .group_max  (frame.group_max),
    .step       (step),
    .block_valid(block_valid),
    .block_ready(block_ready)
);

bind sch_dec_parse_rate sch_dec_parse_rate_chk u_sch_dec_parse_rate_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .depth10    (frame.depth10),
    .qp_top     (frame.qp_max),
    .fire       (fire),
    .step       (step),
    .ahead_ready(ahead_ready),
    .step_k     (step_k),
    .block_qp   (block_qp),
    .k_read     (k_read),
    .k_write    (k_write)
);

bind sch_dec_parse_demux sch_dec_parse_ctx_chk u_sch_dec_parse_ctx_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .frame_init  (frame_init),
    .fire        (fire),
    .segment_end (segment_end),
    .slice_end   (slice_end),
    .col         (col),
    .step_next   (step_next),
    .load        (load_current || load_upcoming || load_later || take_upcoming),
    .take        (take_upcoming),
    .source_fresh(source_fresh),
    .source_col  (source_col),
    .source      (source),
    .hit         (u_store.hit),
    .write_hit   (u_store.write_hit),
    .ready       (u_store.ready),
    .home        (u_store.home),
    .start       (u_store.start),
    .victim      (u_store.victim),
    .capture     (u_store.capture),
    .ram_en      (u_store.ram_en),
    .ram_we      (u_store.ram_we),
    .ram_addr    (u_store.ram_addr)
);
