// =============================================================================
// sch_dec_parse_step_chk.sv : decoder model fill invariants
// =============================================================================

module sch_dec_parse_step_chk
  import sch_pkg::*;
  import sch_dec_parse_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  fire,
    // the contexts are passed whole and only their fills are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input ctx_t                  ctx,
    input ctx_t                  ctx_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [SlotCountW-1:0] slots,
    input logic [ GroupLenW-1:0] group_max
);

  // funnel bits past the fill are zero, so short reads return zeros
  logic clean;

  always_comb begin
    clean = (ctx.hdr_funnel >> ctx.hdr_fill) == '0;
    for (int comp = 0; comp < 3; comp++) begin
      clean = clean && (ctx.comp_funnel[comp] >> ctx.comp_fill[comp]) == '0;
    end
  end

  a_funnel_clean :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> clean)
  else $error("%m: funnel holds bits past its fill");

  a_fill_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire |-> 32'(ctx_next.hdr_fill) < HdrMaxBits + WordW
               && 32'(ctx_next.comp_fill[0]) < 32'(group_max) + WordW
               && 32'(ctx_next.comp_fill[1]) < 32'(group_max) + WordW
               && 32'(ctx_next.comp_fill[2]) < 32'(group_max) + WordW)
  else $error("%m: fill beyond the decoder model bound");

  a_slots_in_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire |-> 32'(slots) * WordW <= 32'(ctx.bits_left))
  else $error("%m: slot taken past the slice budget");

endmodule
