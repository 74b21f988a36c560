// =============================================================================
// sch_dec_recon_chk.sv : reconstruction handshake, order and range checker
// =============================================================================

module sch_dec_recon_chk
  import sch_pkg::*;
#(
    parameter bit SCH_HAS_BP = 1'b1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                depth10,
    input logic                blk_valid,
    input logic                blk_ready,
    input sch_tag_t            blk_tag,
    input logic                pix_valid,
    input logic                pix_ready,
    input sch_tag_t            pix_tag,
    input sch_blk_t            pix_pix,
    input logic                rec_valid,
    input sch_tag_t            rec_tag,
    input sch_mode_e           rec_mode,
    input logic      [QpW-1:0] rec_qp,
    input sch_blk_t            rec_pix,
    input logic                bp_unsupported
);

  // Input register, block-wide stage, two wavefront stages and the block
  // that finishes in the output register's load
  localparam int MaxInFlight = 5;
  localparam int OrderDepth = 8;

  sch_hs_chk #(
      .WIDTH($bits(sch_tag_t) + $bits(sch_blk_t))
  ) u_pix_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(pix_valid),
      .ready(pix_ready),
      .data ({pix_tag, pix_pix})
  );

  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !blk_ready)
  else $error("%m: blk ready high in reset");

  a_reset_rec :
  assert property (@(posedge clk) !rst_n |=> !rec_valid && !bp_unsupported)
  else $error("%m: rec or bp_unsupported high in reset");

  a_rec_matches_pix :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rec_valid |-> pix_valid && rec_tag == pix_tag && rec_pix == pix_pix)
  else $error("%m: rec and pix disagree");

  a_rec_qp :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rec_valid |-> (rec_mode == ModeMid ? rec_qp == qp_max(
      depth10
  ) : (rec_mode == ModeTwo ? rec_qp == '0 : 1'b1)))
  else $error("%m: block qp %0d for mode %0d", rec_qp, rec_mode);

  a_bp_flag :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) bp_unsupported == (rec_valid && rec_mode == ModeBp && !SCH_HAS_BP))
  else $error("%m: bp_unsupported does not match the block");

  a_rec_known :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rec_valid |-> !$isunknown(
      {rec_tag, rec_mode, rec_qp, rec_pix}
  ))
  else $error("%m: reconstruction carries unknown bits");

  // ===========================================================================
  // Sample range
  // ===========================================================================

  logic in_range;

  always_comb begin
    int high;
    high     = depth10 ? 1023 : 255;
    in_range = 1'b1;
    for (int i = 0; i < BlockPixels; i++) begin
      if (int'(rec_pix[i].y) > high) in_range = 1'b0;
      if (int'(rec_pix[i].co) > high || int'(rec_pix[i].co) < -high) in_range = 1'b0;
      if (int'(rec_pix[i].cg) > high || int'(rec_pix[i].cg) < -high) in_range = 1'b0;
    end
  end

  a_rec_range :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) rec_valid |-> in_range)
  else $error("%m: reconstructed sample out of range");

  // ===========================================================================
  // Block order
  // ===========================================================================

  sch_tag_t                             order     [OrderDepth];
  logic        [$clog2(OrderDepth)-1:0] order_in;
  logic        [$clog2(OrderDepth)-1:0] order_out;
  int unsigned                          in_flight;
  logic                                 take;

  assign take = blk_valid && blk_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_in  <= '0;
      order_out <= '0;
      in_flight <= 0;
    end else begin
      if (take) begin
        order[order_in] <= blk_tag;
        order_in        <= order_in + 1'b1;
      end
      if (rec_valid) order_out <= order_out + 1'b1;
      in_flight <= in_flight + (take ? 1 : 0) - (rec_valid ? 1 : 0);
    end
  end

  a_in_flight :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) in_flight <= MaxInFlight && (rec_valid -> in_flight != 0))
  else $error("%m: %0d blocks in flight", in_flight);

  a_rec_order :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rec_valid && in_flight != 0 |-> rec_tag == order[order_out])
  else $error("%m: block left out of order");

endmodule
