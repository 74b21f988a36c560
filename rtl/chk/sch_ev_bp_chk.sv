// =============================================================================
// sch_ev_bp_chk.sv : block-prediction evaluator checker
// =============================================================================

module sch_ev_bp_chk
  import sch_pkg::*;
  import sch_pred_pkg::*;
#(
    parameter int KEY_W = 22
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         nbr_valid,
    input logic                                         nbr_ready,
    input sch_tag_t                                     nbr_tag,
    input sch_blk_t                                     nbr_pix,
    input logic      [  QpW-1:0]                        nbr_qp,
    input logic                                         nbr_above_valid,
    input sch_kctx_t                                    nbr_k,
    input logic                                         in_fill,
    input logic                                         best_done,
    input logic      [KEY_W-1:0]                        best_key,
    input logic                                         err_valid,
    input logic      [  QpW-1:0]                        err_qp,
    input logic      [      2:0][BlockPixels-1:0][11:0] err_value,
    input logic                                         cand_valid,
    input logic                                         cand_ready,
    input sch_tag_t                                     cand_tag,
    input logic      [  QpW-1:0]                        cand_qp,
    input logic                                         cand_offered,
    input logic      [DistW-1:0]                        cand_distortion,
    input logic      [CostW-1:0]                        cand_cost_bits,
    input sch_code_t                                    cand_code,
    input sch_blk_t                                     cand_recon
);

  localparam int CandW = $bits(
      sch_tag_t
  ) + QpW + 1 + DistW + CostW + $bits(
      sch_code_t
  ) + $bits(
      sch_blk_t
  );

  function automatic logic offset_inside(logic [BlockColW-1:0] col, logic [BlockColW-1:0] blocks,
                                         logic [4:0] index);
    int x;
    x = BlockW * int'(col) + int'(index) - 16;
    return x >= 0 && x + BlockW <= BlockW * int'(blocks);
  endfunction

  function automatic int code_cost(logic [HdrLenW-1:0] hdr_len,
                                   logic [2:0][3:0][GroupLenW-1:0] length);
    int sum;
    sum = int'(hdr_len);
    for (int comp = 0; comp < 3; comp++) begin
      for (int g = 0; g < 4; g++) begin
        sum += int'(length[comp][g]);
      end
    end
    return sum;
  endfunction

  logic [2:0][3:0][GroupLenW-1:0] cand_length;

  always_comb begin
    for (int comp = 0; comp < 3; comp++) begin
      cand_length[comp] = cand_code.comp[comp].len;
    end
  end

  // Every sample is within 2^(s-1) of its source, or exact for s = 0.
  function automatic logic within_bound(logic [2:0][BlockPixels-1:0][11:0] error,
                                        logic [QpW-1:0] qp);
    int bound;
    for (int comp = 0; comp < 3; comp++) begin
      bound = (qp_shift(comp, qp) == 0) ? 0 : 1 << (qp_shift(comp, qp) - 1);
      for (int i = 0; i < BlockPixels; i++) begin
        if (int'($signed(error[comp][i])) > bound || -int'($signed(error[comp][i])) > bound) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  // The source shares the reset, and its valid is not judged in reset
  // because ready is low there. The window is left out of the data, as its
  // columns outside the slice may be unknown.
  a_nbr_known :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !$isunknown(nbr_valid))
  else $error("%m: block valid unknown");

  a_nbr_held :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) nbr_valid && !nbr_ready |=> nbr_valid && $stable(
      {nbr_tag, nbr_pix, nbr_qp, nbr_above_valid, nbr_k}
  ))
  else $error("%m: block dropped or changed while stalled");

  sch_hs_chk #(
      .WIDTH(CandW)
  ) u_cand_hs_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(cand_valid),
      .ready(cand_ready),
      .data({
        cand_tag, cand_qp, cand_offered, cand_distortion, cand_cost_bits, cand_code, cand_recon
      })
  );

  // Blocks leave as candidates in the order they were taken, none lost
  sch_tag_t taken_tags[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_tags.delete();
    end else begin
      if (cand_valid && cand_ready) begin
        if (taken_tags.size() == 0) begin
          $error("%m: candidate without a taken block");
        end else begin
          if (cand_tag != taken_tags[0]) begin
            $error("%m: candidate out of order or a block lost");
          end
          void'(taken_tags.pop_front());
        end
      end
      if (nbr_valid && nbr_ready) begin
        taken_tags.push_back(nbr_tag);
      end
    end
  end

  a_above_row :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) nbr_valid |-> nbr_above_valid == (nbr_tag.row != '0))
  else $error("%m: line pair above flagged against the block row");

  // ===========================================================================
  // Search and quantizer
  // ===========================================================================

  // in_fill marks the first of the four clocks that the search spends on a
  // block. The search waits only for a block to be taken, never for the
  // candidate, and at most the two blocks of the slots wait for it.
  localparam int BlockClocks = 4;
  localparam int Slots = 2;

  int unsigned unsearched;
  int unsigned since_fill;

  always @(posedge clk) begin
    if (!rst_n) begin
      unsearched <= 0;
      since_fill <= BlockClocks;
    end else begin
      unsearched <= unsearched + int'(nbr_valid && nbr_ready) - int'(in_fill);
      if (in_fill) begin
        since_fill <= 1;
      end else if (since_fill < BlockClocks) begin
        since_fill <= since_fill + 1;
      end
    end
  end

  a_input_rate :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) in_fill |=> !in_fill [* 3])
  else $error("%m: blocks entered the search closer than four clocks");

  a_search_ahead :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) unsearched != 0 && since_fill >= BlockClocks |-> in_fill)
  else $error("%m: search idle while a taken block waits");

  a_search_taken :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) in_fill |-> unsearched != 0)
  else $error("%m: search started without a taken block");

  a_slots :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) unsearched <= Slots)
  else $error("%m: more blocks taken than the slots hold");

  // The quantizer stages hold one block at a time and later stages read the
  // values of earlier ones in place, which is safe only with this spacing.
  a_quantizer_rate :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) err_valid |=> !err_valid [* 3])
  else $error("%m: blocks reached the quantizer stages closer than four clocks");

  a_legal_winner :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) best_done |-> best_key != '1)
  else $error("%m: no legal offset won the search");

  a_error_bound :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) err_valid |-> within_bound(
      err_value, err_qp
  ))
  else $error("%m: reconstruction error above the bound");

  // ===========================================================================
  // Candidate contents
  // ===========================================================================

  a_code_shape :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cand_valid |-> cand_code.mode == ModeBp && cand_code.hdr_len == HdrLenW'(7) &&
      !cand_code.two && cand_code.map == '0 && cand_code.pred == '0)
  else $error("%m: block-prediction code malformed");

  a_cost_sum :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cand_valid |-> int'(cand_cost_bits) == code_cost(
      cand_code.hdr_len, cand_length
  ))
  else $error("%m: cost differs from the code lengths");

  a_offered_row :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cand_valid |-> cand_offered == (cand_tag.row != '0))
  else $error("%m: candidate offered against the block row");

  a_offset_inside :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cand_valid |-> offset_inside(
      cand_tag.col, cand_tag.slice_blocks, cand_code.offset
  ) && (cand_offered || cand_code.offset == 5'd16))
  else $error("%m: offset reaches outside the slice");

endmodule
