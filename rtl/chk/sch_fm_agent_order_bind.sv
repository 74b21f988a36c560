// =============================================================================
// sch_fm_agent_order_bind.sv : attaches the agent read order checker
// =============================================================================

bind sch_fm_agent sch_fm_agent_order_chk u_sch_fm_agent_order_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rd_cmd_valid(rd.cmd_valid),
    .rd_cmd_ready(rd.cmd_ready),
    .rd_cmd_data (rd.cmd_type == sch_pkg::RdData),
    .rd_cmd_tag  (rd.cmd_tag),
    .rd_r_valid  (rd.r_valid),
    .rd_r_ready  (rd.r_ready),
    .rd_r_last   (rd.r_last),
    .rd_r_tag    (rd.r_tag)
);
