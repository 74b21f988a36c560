// =============================================================================
// sch_mux_zero_order_bind.sv : attaches the zero queue order checker
// =============================================================================

bind sch_mux_zero sch_mux_zero_order_chk #(
    .DEPTH(DEPTH)
) u_sch_mux_zero_order_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .slice_beats (slice_beats),
    .push_valid  (push_valid),
    .push_ready  (push_ready),
    .push_entry  (push_entry),
    .leaves_queue(head_valid && head_ready),
    .offer_valid (offer_valid),
    .offer       (offer),
    .take        (take),
    .idle        (idle)
);
