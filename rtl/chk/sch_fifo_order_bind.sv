// =============================================================================
// sch_fifo_order_bind.sv : attaches the FIFO order checker
// =============================================================================

bind sch_fifo sch_fifo_order_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_sch_fifo_order_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
