// =============================================================================
// sch_dec_parse_step_chk.sv : decoder model fill and pull invariants
// =============================================================================

module sch_dec_parse_step_chk
  import sch_pkg::*;
  import sch_dec_parse_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  fire,
    // the contexts are passed whole and only their fills and pulls are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input ctx_t                  ctx,
    input ctx_t                  ctx_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [SlotCountW-1:0] slots,
    input logic [ GroupLenW-1:0] group_max,
    input logic [           1:0] step,
    input logic                  block_valid,
    input logic                  block_ready
);

  // funnel bits past the fill are zero, so short reads return zeros
  logic clean;

  always_comb begin
    clean = ((ctx.hdr_funnel >> ctx.hdr_drop) >> ctx.hdr_fill) == '0;
    for (int comp = 0; comp < 3; comp++) begin
      clean = clean && ((ctx.comp_funnel[comp] >> ctx.comp_drop[comp]) >> ctx.comp_fill[comp]) == '0;
    end
  end

  a_funnel_clean :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) fire |-> clean)
  else $error("%m: funnel holds bits past its fill");

  a_fill_bounds :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fire |-> 32'(ctx_next.hdr_fill) < HdrMaxBits + WordW && 32'(ctx_next.comp_fill[0]) <
      32'(group_max) + WordW && 32'(ctx_next.comp_fill[1]) < 32'(group_max) + WordW &&
      32'(ctx_next.comp_fill[2]) < 32'(group_max) + WordW)
  else $error("%m: fill beyond the decoder model bound");

  a_slots_in_budget :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fire |-> 32'(slots) * WordW <= 32'(ctx.bits_left))
  else $error("%m: slot taken past the slice budget");

  // ===========================================================================
  // Slot pulls
  // ===========================================================================

  // The pulls set up a step ahead must match the model run on the context at
  // the step. Each substream in turn takes slots while it is short of a whole
  // chunk and slots remain.
  grant_t model;

  always_comb begin
    int unsigned slots_left;
    int unsigned fill;
    int unsigned taken;

    slots_left = 0;
    for (int unsigned m = 1; m <= StepSlotsMax; m++) begin
      if (WordW * m <= 32'(ctx.bits_left)) slots_left = m;
    end

    model = '0;
    taken = 0;
    if (step == 2'd0 && 32'(ctx.hdr_fill) < HdrMaxBits && taken < slots_left) begin
      model.hdr = 1'b1;
      taken++;
    end
    for (int comp = 0; comp < 3; comp++) begin
      model.first[comp] = SlotCountW'(taken);
      fill = 32'(ctx.comp_fill[comp]);
      for (int i = 0; i < StepSlotsMax; i++) begin
        if (fill < 32'(group_max) && taken < slots_left) begin
          fill += WordW;
          taken++;
          model.comp[comp] = model.comp[comp] + 1'b1;
        end
      end
    end
    model.total = SlotCountW'(taken);
  end

  a_pulls_match_model :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) fire |-> ctx.grant == model)
  else
    $error(
        "%m: pulls %p at step %0d, the model gives %p",
        $sampled(
            ctx.grant
        ),
        $sampled(
            step
        ),
        $sampled(
            model
        )
    );

  // ===========================================================================
  // Block output
  // ===========================================================================

  a_block_taken :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) block_valid |-> block_ready)
  else $error("%m: a parsed block found the block queue full");

endmodule
