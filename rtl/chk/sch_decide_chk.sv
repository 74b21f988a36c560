// =============================================================================
// sch_decide_chk.sv : decision join, rule and budget checker
// =============================================================================

module sch_decide_chk
  import sch_pkg::*;
#(
    parameter bit                  SCH_HAS_10BIT = 1'b1,
    parameter bit                  SCH_HAS_BP    = 1'b1,
    parameter logic [NumModes-1:0] CAND_PRESENT  = 5'b11111
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      fmt_depth10,
    input logic      [  BudgetW-1:0] fmt_budget,
    input logic      [          7:0] fmt_reserve_f,
    input logic      [          9:0] fmt_reserve_t,
    input logic      [ NumModes-1:0] in_valid,
    input logic      [ NumModes-1:0] in_ready,
    input sch_tag_t                  in_tag         [NumModes],
    input logic      [      QpW-1:0] in_qp          [NumModes],
    input logic      [ NumModes-1:0] in_offered,
    input logic      [    DistW-1:0] in_distortion  [NumModes],
    input logic      [    CostW-1:0] in_cost        [NumModes],
    input sch_code_t                 in_code        [NumModes],
    input sch_blk_t                  in_recon       [NumModes],
    input logic      [ NumModes-1:0] take,
    input logic      [ NumModes-1:0] held,
    input logic      [ NumModes-1:0] held_offered,
    input sch_code_t                 held_code      [NumModes],
    input logic                      launch,
    input logic                      product_valid,
    input logic                      rule_valid,
    input logic                      qualifying,
    input logic      [ NumModes-1:0] allowed,
    input logic      [ NumModes-1:0] fits_budget,
    input logic      [ NumModes-1:0] winner,
    input logic                      release_block,
    input logic      [SliceIdxW-1:0] block_slice,
    input logic      [SliceColW-1:0] block_slice_col,
    input logic      [BlockNumW-1:0] block_n,
    input logic      [BlockNumW-1:0] block_nb,
    input logic      [    CostW-1:0] chosen_cost,
    input logic                      code_valid,
    input logic                      code_ready,
    input sch_tag_t                  code_tag,
    input logic      [      QpW-1:0] code_qp,
    input logic      [    CostW-1:0] code_cost,
    input sch_code_t                 code_code,
    input logic                      rec_valid,
    input sch_tag_t                  rec_tag,
    input sch_mode_e                 rec_mode,
    input logic      [      QpW-1:0] rec_qp
);

  localparam int Cands = NumModes;
  localparam int CandMid = int'(ModeMid);
  localparam int CandTwo = int'(ModeTwo);
  localparam int CandBp = int'(ModeBp);
  localparam int CandDataW = $bits(
      sch_tag_t
  ) + QpW + 1 + DistW + CostW + $bits(
      sch_code_t
  ) + $bits(
      sch_blk_t
  );
  localparam int CodeDataW = $bits(sch_tag_t) + QpW + CostW + $bits(sch_code_t);

  logic depth10;
  assign depth10 = SCH_HAS_10BIT && fmt_depth10;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  for (genvar index = 0; index < Cands; index++) begin : g_input
    if (CAND_PRESENT[index]) begin : g_present
      sch_hs_chk #(
          .WIDTH(CandDataW)
      ) u_hs_chk (
          .clk(clk),
          .rst_n(rst_n),
          .valid(in_valid[index]),
          .ready(in_ready[index]),
          .data({
            in_tag[index],
            in_qp[index],
            in_offered[index],
            in_distortion[index],
            in_cost[index],
            in_code[index],
            in_recon[index]
          })
      );

      a_one_take_per_block :
      assert property (@(posedge clk) disable iff (!rst_n) take[index] |-> !held[index])
      else $error("%m: candidate %0d taken twice for one block", index);

    end else begin : g_absent

      a_absent_ready :
      assert property (@(posedge clk) rst_n && $past(rst_n) |-> in_ready[index])
      else $error("%m: absent candidate %0d not ready", index);
    end
  end

  sch_hs_chk #(
      .WIDTH(CodeDataW)
  ) u_code_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(code_valid),
      .ready(code_ready),
      .data ({code_tag, code_qp, code_cost, code_code})
  );

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> in_ready == '0)
  else $error("%m: candidate ready high in reset");

  a_rec_in_reset :
  assert property (@(posedge clk) !rst_n |=> !rec_valid)
  else $error("%m: rec valid high in reset");

  // ===========================================================================
  // Join
  // ===========================================================================

  // Own copies of every present candidate's tag and QP, compared when the
  // block launches
  sch_tag_t           seen_tag[Cands];
  logic     [QpW-1:0] seen_qp [Cands];

  always_ff @(posedge clk) begin
    for (int index = 0; index < Cands; index++) begin
      if (take[index]) begin
        seen_tag[index] <= in_tag[index];
        seen_qp[index]  <= in_qp[index];
      end
    end
  end

  for (genvar index = 0; index < Cands; index++) begin : g_join
    if (CAND_PRESENT[index]) begin : g_present

      a_same_tag :
      assert property (@(posedge clk) disable iff (!rst_n) launch |->
          seen_tag[index] == seen_tag[CandMid])
      else $error("%m: candidate %0d tag differs from midpoint tag", index);

      a_same_qp :
      assert property (@(posedge clk) disable iff (!rst_n) launch |->
          seen_qp[index] == seen_qp[CandMid])
      else $error("%m: candidate %0d QP differs from midpoint QP", index);

      a_mode_of_slot :
      assert property (@(posedge clk) disable iff (!rst_n) launch && held_offered[index] |->
          held_code[index].mode == sch_mode_e'(index))
      else $error("%m: candidate %0d offers mode %0d", index, held_code[index].mode);
    end
  end

  a_block_number :
  assert property (@(posedge clk) disable iff (!rst_n) take[CandMid] |->
      in_tag[CandMid].n < in_tag[CandMid].nb)
  else $error("%m: block %0d of %0d", in_tag[CandMid].n, in_tag[CandMid].nb);

  a_qp_range :
  assert property (@(posedge clk) disable iff (!rst_n) take[CandMid] |-> in_qp[CandMid] <= qp_max(
      depth10
  ))
  else $error("%m: QP %0d above QP_MAX", in_qp[CandMid]);

  a_midpoint_offered :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> held_offered[CandMid])
  else $error("%m: midpoint not offered");

  // ===========================================================================
  // Rules
  // ===========================================================================

  logic [Cands-1:0] rule_allowed;

  always_ff @(posedge clk) begin
    if (product_valid) begin
      rule_allowed <= allowed;
    end
  end

  if (CAND_PRESENT[CandTwo]) begin : g_two_forced
    a_two_fits :
    assert property (@(posedge clk) disable iff (!rst_n) product_valid && qualifying |->
        allowed[CandTwo])
    else $error("%m: qualifying block, two-color not allowed");
  end

  a_midpoint_fits :
  assert property (@(posedge clk) disable iff (!rst_n) product_valid |-> fits_budget[CandMid])
  else $error("%m: midpoint does not fit the budget");

  a_midpoint_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) product_valid && !qualifying |->
      allowed[CandMid])
  else $error("%m: midpoint not allowed");

  a_one_winner :
  assert property (@(posedge clk) disable iff (!rst_n) rule_valid |-> $onehot(winner))
  else $error("%m: winner %b", winner);

  a_winner_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) rule_valid |-> (winner & ~rule_allowed) == '0)
  else $error("%m: winner %b outside the allowed set %b", winner, rule_allowed);

  if (!SCH_HAS_BP) begin : g_no_bp
    a_no_bp :
    assert property (@(posedge clk) disable iff (!rst_n) rule_valid |-> !winner[CandBp])
    else $error("%m: block prediction chosen in a build without it");
  end

  // ===========================================================================
  // Budget
  // ===========================================================================

  // Own running count of the bits of each slice column
  longint used[MaxSlicesPerRow];
  longint used_now;
  longint limit_now;

  always_comb begin
    used_now = (block_n == '0) ? 0 : used[block_slice_col];
    used_now = used_now + longint'(chosen_cost);
    limit_now = longint'(fmt_budget) - longint'(fmt_reserve_t) -
        longint'(fmt_reserve_f) * (longint'(block_nb) - longint'(block_n) - 1);
  end

  always_ff @(posedge clk) begin
    if (release_block) begin
      used[block_slice_col] <= used_now;
    end
  end

  a_slice_budget :
  assert property (@(posedge clk) disable iff (!rst_n) release_block |-> used_now <= limit_now)
  else $error("%m: slice %0d uses %0d bits, limit %0d", block_slice, used_now, limit_now);

  a_slice_column :
  assert property (@(posedge clk) disable iff (!rst_n) release_block |->
      32'(block_slice_col) < MaxSlicesPerRow)
  else $error("%m: slice column %0d", block_slice_col);

  // ===========================================================================
  // Outputs
  // ===========================================================================

  a_rec_with_code :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |->
      code_valid && rec_tag == code_tag && rec_qp == code_qp && rec_mode == code_code.mode)
  else $error("%m: rec pulse disagrees with the code output");

  a_rec_per_release :
  assert property (@(posedge clk) disable iff (!rst_n) release_block |=> rec_valid)
  else $error("%m: no rec pulse for a released block");

  a_block_qp :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |->
      (rec_mode == ModeMid && rec_qp == qp_max(
      depth10
  )) || (rec_mode == ModeTwo && rec_qp == '0) ||
      (rec_mode inside {ModeXform, ModeDpcm, ModeBp} && rec_qp == seen_qp[CandMid]))
  else $error("%m: block QP %0d for mode %0d", rec_qp, rec_mode);

endmodule
