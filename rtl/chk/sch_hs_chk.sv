// =============================================================================
// sch_hs_chk.sv : valid/ready handshake checker
// =============================================================================

module sch_hs_chk #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  // Reset is synchronous, so valid must be low from the edge after rst_n is
  // first seen low.
  a_reset_valid :
  assert property (@(posedge clk) !rst_n |=> !valid)
  else $error("%m: valid high in reset");

  a_known :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !$isunknown({valid, ready}))
  else $error("%m: valid or ready unknown");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) valid && !ready |=> valid)
  else $error("%m: valid dropped before ready");

  a_data_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) valid && !ready |=> $stable(data))
  else $error("%m: data changed while stalled");

endmodule
