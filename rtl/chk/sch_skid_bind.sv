// =============================================================================
// sch_skid_bind.sv : checker binding of the skid register
// =============================================================================

bind sch_skid sch_skid_chk #(
    .WIDTH(WIDTH)
) u_sch_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .full     (full),
    .held     (held)
);
