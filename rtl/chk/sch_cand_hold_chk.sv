// =============================================================================
// sch_cand_hold_chk.sv : candidate payload hold checker
// =============================================================================

module sch_cand_hold_chk #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 1,
    parameter int SCORES = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic              in_ready,
    input logic [ WIDTH-1:0] in_data,
    input logic [SCORES-1:0] score_valid,
    input logic [SCORES-1:0] score_ready,
    input logic [ WIDTH-1:0] out_data,
    input logic              retire,
    input logic              move,
    input logic              held,
    input logic [SCORES-1:0] scored
);

  // Data are compared with === because a payload may carry unknown bits.

  a_scores_in_reset :
  assert property (@(posedge clk) !rst_n |=> score_valid == '0 && !held)
  else $error("%m: score offered or payload held after reset");

  a_known :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !$isunknown(
      {in_valid, in_ready, score_valid, score_ready, retire}
  ))
  else $error("%m: handshake unknown");

  // The output register keeps its candidate until the payload moves.
  a_in_held :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) in_valid && !in_ready |=> in_valid && in_data === $past(
      in_data
  ))
  else $error("%m: output register changed before its payload moved");

  // A score is offered once, and stays until taken.
  for (genvar s = 0; s < SCORES; s++) begin : g_score
    a_score_stays :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) score_valid[s] && !score_ready[s] |=> score_valid[s])
    else $error("%m: score %0d withdrawn before taken", s);
    a_score_once :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) score_valid[s] && score_ready[s] && !move |=> !score_valid[s])
    else $error("%m: score %0d offered again after it was taken", s);
  end

  a_move_scored :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) move |-> in_valid && &(scored | (score_valid & score_ready)))
  else $error("%m: payload moved before every score was taken");

  a_retire_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) retire |-> held)
  else $error("%m: retire with no payload held");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) held && !retire |=> held && out_data === $past(
      out_data
  ))
  else $error("%m: held payload changed before its retire");

  if (DEPTH == 1) begin : g_one
    a_move_room :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) move |-> !held || retire)
    else $error("%m: payload moved into a full hold");
    a_move_lands :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) move |=> held && out_data === $past(
        in_data
    ))
    else $error("%m: moved payload not in the hold");
  end

endmodule
