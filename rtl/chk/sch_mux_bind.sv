// =============================================================================
// sch_mux_bind.sv : attaches the mux checkers
// =============================================================================

bind sch_mux sch_mux_chk #(
    .SCH_HAS_10BIT(SCH_HAS_10BIT),
    .ZERO_DEPTH   (ZERO_DEPTH),
    .BALANCE_DEPTH(BALANCE_DEPTH),
    .HEADER_DEPTH (HEADER_DEPTH)
) u_sch_mux_chk (
    .clk(clk),
    .rst_n(rst_n),
    .step_valid(step.valid),
    .step_ready(step.ready),
    .step_tag(step.tag),
    .step_step(step.step),
    .step_hdr(step.hdr),
    .step_hdr_len(step.hdr_len),
    .step_data(step.data),
    .step_len(step.len),
    .fmt_depth10(cfg.fmt.depth10),
    .fmt_spr(cfg.fmt.spr),
    .fmt_slice_beats(cfg.fmt.slice_beats),
    .cmd_valid(wr.cmd_valid),
    .cmd_ready(wr.cmd_ready),
    .cmd_type(wr.cmd_type),
    .cmd_slice(wr.cmd_slice),
    .cmd_row(wr.cmd_row),
    .cmd_beat(wr.cmd_beat),
    .cmd_len(wr.cmd_len),
    .w_valid(wr.w_valid),
    .w_ready(wr.w_ready),
    .w_data(wr.w_data),
    .w_strb(wr.w_strb),
    .w_last(wr.w_last),
    .fire(fire),
    .slice_end(slice_end),
    .room_after(u_slots.updated.room),
    .complete({
      g_comp[2].u_funnel.complete,
      g_comp[1].u_funnel.complete,
      g_comp[0].u_funnel.complete,
      u_hdr_funnel.complete
    }),
    .assigned({
      g_comp[2].u_funnel.assigned,
      g_comp[1].u_funnel.assigned,
      g_comp[0].u_funnel.assigned,
      u_hdr_funnel.assigned
    }),
    .zero_level(u_zero.count),
    .push_count(push_count),
    .push_item(push_item),
    .item_valid(item_valid),
    .item(item),
    .item_taken(item_taken)
);

bind sch_mux_comb sch_mux_comb_chk #(
    .ROWS_IN_FLIGHT(ROWS_IN_FLIGHT),
    .RESERVE       (ZeroReserve)
) u_sch_mux_comb_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .slice_beats    (slice_beats),
    .mode_current   (mode[current]),
    .mode_other     (mode[!current]),
    .current        (current),
    .flush_bank     (flush_bank),
    .done           (done),
    .item_taken     (item_taken),
    .port_place     (port_place),
    .port_slot      (port_slot),
    .seg_valid      (seg_valid),
    .seg_last       (seg.last),
    .short_valid    (short_valid),
    .zero_push_valid(zero_push_valid),
    .zero_kind      (zero_push.kind),
    .zero_beat      (zero_push.beat),
    .cmd_push       (cmd_push),
    .cmd_kind       (cmd.kind),
    .cmd_beat       (cmd.beat),
    .cmd_len        (cmd.len),
    .beat_push      (beat_push),
    .beat_last      (beat.last),
    .rows_open      (32'(rows_open)),
    .row_mark_sent  (choose_zero && zero_offer.kind == WrRowEnd),
    .slot_limit     (slot_limit)
);

bind sch_mux_window sch_mux_window_chk #(
    .LINES(LINES)
) u_sch_mux_window_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .open      (open),
    .advance   (advance),
    .zero_mark (zero_mark),
    .zero_slot (zero_slot),
    .base_line (base_line),
    .base_index(base_index),
    .port_write(port_write),
    .port_slot (port_slot),
    .port_below(port_below),
    .port_above(port_above),
    .filled    (filled),
    .port_index(port_index)
);

bind sch_mux_context sch_mux_context_chk u_sch_mux_context_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .fire     (fire),
    .found    (found),
    .hit      (hit),
    .ready    (ready),
    .home     (home),
    .start    (start),
    .capture  (capture),
    .ram_en   (ram_en),
    .ram_we   (ram_we),
    .job_owner(job_owner)
);
