// =============================================================================
// sch_regs_chk.sv : APB port and frame sequencing rules of the registers
// =============================================================================

module sch_regs_chk
  import sch_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    // APB
    input logic            psel,
    input logic            penable,
    input logic            pwrite,
    input logic            pready,
    input logic     [31:0] prdata,
    input logic            pslverr,
    // control
    input logic            enc_en,
    input logic            sof_allow,
    input logic            cfg_ok,
    input logic            sof_take,
    input logic            enc_frame_done,
    input logic            dec_start_allow,
    input logic            dec_frame_start,
    input logic            dec_frame_done,
    input logic            irq,
    // state
    input logic            enc_busy,
    input logic            dec_busy,
    input logic            fmt_hold,
    input logic            format_change,
    input logic            take_accepted,
    input logic            settled,
    input logic            dec_en,
    // configuration sets
    input sch_fmt_t        enc_fmt,
    input sch_win_t        enc_win,
    input sch_fmt_t        dec_fmt
);

  // ===========================================================================
  // APB port
  // ===========================================================================

  a_pready_level :
  assert property (@(posedge clk) pready == rst_n)
  else $error("%m: pready %b with rst_n %b", pready, rst_n);

  a_quiet_outside_access :
  assert property (@(posedge clk) !(psel && penable) |-> prdata == '0 && !pslverr)
  else $error("%m: read data or error outside an access phase");

  a_write_reads_zero :
  assert property (@(posedge clk) psel && penable && pwrite |-> prdata == '0)
  else $error("%m: read data during a write");

  a_irq_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq)
  else $error("%m: irq high in reset");

  a_known :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !$isunknown(
      {sof_allow, cfg_ok, dec_start_allow, irq, pslverr}
  ))
  else $error("%m: control output unknown");

  // ===========================================================================
  // Frame sequencing
  // ===========================================================================

  a_sof_allow :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) sof_allow |-> enc_en && settled && !enc_busy && !(format_change && dec_busy))
  else $error("%m: sof_allow while the encoder may not start");

  a_take_allowed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) sof_take |-> sof_allow)
  else $error("%m: sof_take without sof_allow");

  a_dec_start_allow :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) dec_start_allow |-> dec_en && !dec_busy && !fmt_hold)
  else $error("%m: dec_start_allow while the decoder may not start");

  a_dec_start_allowed :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) dec_frame_start |-> dec_start_allow)
  else $error("%m: dec_frame_start without dec_start_allow");

  a_no_start_with_format_take :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !(dec_frame_start && take_accepted && format_change))
  else $error("%m: decoder start in the clock of a format-changing take");

  a_hold_in_frame :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) fmt_hold |-> enc_busy)
  else $error("%m: FMT_HOLD outside an encoder frame");

  a_cfg_ok_settled :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cfg_ok |-> settled)
  else $error("%m: cfg_ok while recomputing");

  a_done_in_frame :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) enc_frame_done |-> enc_busy)
  else $error("%m: enc_frame_done outside an encoder frame");

  a_dec_done_in_frame :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) dec_frame_done |-> dec_busy)
  else $error("%m: dec_frame_done outside a decoder frame");

  // ===========================================================================
  // Configuration sets
  // ===========================================================================

  a_enc_cfg_stable :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !sof_take |=> $stable(
      {enc_fmt, enc_win}
  ))
  else $error("%m: encoder set changed without a take");

  a_dec_cfg_stable :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !dec_frame_start |=> $stable(
      dec_fmt
  ))
  else $error("%m: decoder set changed without a frame start");

endmodule
