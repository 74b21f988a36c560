// =============================================================================
// sch_dec_recon_chk.sv : reconstruction handshake and pulse checker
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
    input sch_mode_e           blk_mode,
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

  a_rec_per_block :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid == $past(blk_valid && blk_ready))
  else $error("%m: rec pulse does not follow an accepted block");

  a_rec_matches_pix :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid |-> pix_valid && rec_tag == pix_tag && rec_pix == pix_pix)
  else $error("%m: rec and pix disagree");

  a_rec_qp :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid |-> (rec_mode == ModeMid ? rec_qp == qp_max(
      depth10
  ) : (rec_mode == ModeTwo ? rec_qp == '0 : 1'b1)))
  else $error("%m: block qp %0d for mode %0d", rec_qp, rec_mode);

  a_bp_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      bp_unsupported == (rec_valid && rec_mode == ModeBp && !SCH_HAS_BP))
  else $error("%m: bp_unsupported does not match the block");

  /* verilator lint_off UNUSEDSIGNAL */
  // the input mode is kept for waveform reading
  sch_mode_e unused_mode;
  assign unused_mode = blk_mode;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
