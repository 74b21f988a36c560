// =============================================================================
// sch_skid_chk.sv : skid register checker
// =============================================================================

module sch_skid_chk #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             full,
    input logic [WIDTH-1:0] held
);

  // Data are compared with === because a payload may carry unknown bits, such
  // as window columns outside the slice, which must still be carried intact.

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("%m: input ready high in reset");

  a_empty_after_reset :
  assert property (@(posedge clk) !rst_n |=> !full)
  else $error("%m: register full after reset");

  a_known :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !$isunknown(
      {in_ready, out_valid, out_ready}
  ))
  else $error("%m: valid or ready unknown");

  a_full_not_ready :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) full |-> !in_ready)
  else $error("%m: input taken while the register is full");

  a_out_held :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) out_valid && !out_ready |=> out_valid && out_data === $past(
      out_data
  ))
  else $error("%m: output dropped or changed while stalled");

  // ===========================================================================
  // Contents
  // ===========================================================================

  a_pass_through :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !full && in_valid |-> out_valid && out_data === in_data)
  else $error("%m: input offered while empty does not reach the output");

  a_stored :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) in_valid && in_ready && !out_ready |=> full && held === $past(
      in_data
  ))
  else $error("%m: stalled input not stored");

  a_kept :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) full && !out_ready |=> full && held === $past(
      held
  ))
  else $error("%m: full register lost or changed its entry");

  a_drained :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) full && out_ready |=> !full)
  else $error("%m: entry taken but the register stays full");

  a_full_output :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) full |-> out_valid && out_data === held)
  else $error("%m: full register not offered at the output");

endmodule
