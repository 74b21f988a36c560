// =============================================================================
// sch_cand_hold_bind.sv : checker binding of the candidate payload hold
// =============================================================================

bind sch_cand_hold sch_cand_hold_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .SCORES(SCORES)
) u_sch_cand_hold_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_data    (in_data),
    .score_valid(score_valid),
    .score_ready(score_ready),
    .out_data   (out_data),
    .retire     (retire),
    .move       (move),
    .held       (held),
    .scored     (scored)
);
