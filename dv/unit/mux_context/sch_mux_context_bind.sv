// =============================================================================
// sch_mux_context_bind.sv : context checker bind without the rest of the mux
// =============================================================================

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
