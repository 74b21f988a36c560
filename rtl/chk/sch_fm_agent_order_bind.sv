// =============================================================================
// sch_fm_agent_order_bind.sv : attaches the agent order checker
// =============================================================================

bind sch_fm_agent sch_fm_agent_order_chk u_sch_fm_agent_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rd_cmd_valid(rd.cmd_valid),
    .rd_cmd_ready(rd.cmd_ready),
    .rd_cmd_data(rd.cmd_type == sch_pkg::RdData),
    .rd_cmd_tag(rd.cmd_tag),
    .rd_r_valid(rd.r_valid),
    .rd_r_ready(rd.r_ready),
    .rd_r_last(rd.r_last),
    .rd_r_tag(rd.r_tag),
    .wr_passes(wr_head_taken && wr_head_data),
    .wr_row(wr_head_row),
    .rd_passes(rd_head_taken && rd_head_data),
    .rd_row(rd_head_row),
    .enc_has_rd_row(enc_has_rd_row),
    .dec_has_wr_row(dec_has_wr_row),
    .wr_cmd_fire   (wr.cmd_valid && wr.cmd_ready && (wr.cmd_type == sch_pkg::WrData
        || wr.cmd_type == sch_pkg::WrZero)),
    .wr_cmd_slice(wr.cmd_slice),
    .wr_cmd_beat(wr.cmd_beat),
    .wr_cmd_len(wr.cmd_len),
    .base_beats(enc_cfg.fmt.fm_base[31:4]),
    .slice_beats(enc_cfg.fmt.slice_beats),
    .aw_fire(axi.awvalid && axi.awready),
    .awvalid(axi.awvalid),
    .aw_beat(axi.awaddr[31:4]),
    .awlen(axi.awlen),
    .aw_cmd_last(u_wr.aw_cmd_last)
);
