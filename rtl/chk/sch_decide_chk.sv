// =============================================================================
// sch_decide_chk.sv : decision handshake, rule and rate control checker
// =============================================================================

module sch_decide_chk
  import sch_pkg::*;
  import sch_pred_pkg::*;
#(
    parameter bit                  SCH_HAS_BP   = 1'b1,
    parameter logic [NumModes-1:0] CAND_PRESENT = 5'b11111,
    parameter int                  OUT_DEPTH    = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                depth10,
    input logic      [            BudgetW-1:0] fmt_budget,
    input logic      [                    7:0] fmt_reserve_f,
    input logic      [                    9:0] fmt_reserve_t,
    input logic      [                    3:0] fmt_bpp,
    input sch_qpt_t  [     QpTableEntries-1:0] qpt,
    input logic      [           NumModes-1:0] in_valid,
    input logic      [           NumModes-1:0] in_ready,
    input sch_tag_t                            in_tag       [NumModes],
    input logic      [                QpW-1:0] in_qp        [NumModes],
    input logic      [           NumModes-1:0] in_offered,
    input sch_code_t                           in_code      [NumModes],
    input logic      [              DistW-1:0] in_distortion[NumModes],
    input logic      [              CostW-1:0] in_cost      [NumModes],
    input sch_blk_t                            in_recon     [NumModes],
    input logic      [           NumModes-1:0] retire,
    input logic                                launch,
    input logic                                loop_held,
    input sch_tag_t                            loop_tag,
    input logic                                loop_done,
    input logic                                last_dpcm,
    input logic                                at4,
    input logic                                at6,
    input logic                                at8,
    input logic      [           NumModes-1:0] other_win    [       2],
    input logic      [              CostW-1:0] chosen_cost,
    input sch_mode_e                           chosen_mode,
    input logic      [$clog2(OUT_DEPTH+1)-1:0] out_count,
    input logic      [  $clog2(OUT_DEPTH)-1:0] stage_pointer,
    input logic      [  $clog2(OUT_DEPTH)-1:0] write_pointer,
    input logic      [  $clog2(OUT_DEPTH)-1:0] read_pointer,
    input logic                                code_valid,
    input logic                                code_ready,
    input sch_tag_t                            code_tag,
    input logic      [                QpW-1:0] code_qp,
    input logic      [              CostW-1:0] code_cost,
    input sch_code_t                           code_code,
    input logic                                rec_valid,
    input sch_tag_t                            rec_tag,
    input sch_mode_e                           rec_mode,
    input logic      [                QpW-1:0] rec_qp,
    input logic      [                QpW-1:0] chosen_qp,
    input sch_blk_t                            rec_pix,
    input logic                                fb_valid,
    input sch_tag_t                            fb_tag,
    input sch_blk_t                            fb_pix,
    input logic      [                QpW-1:0] fb_qp_ahead
);

  localparam int Cands = NumModes;
  localparam int CandMid = int'(ModeMid);
  localparam int CandDpcm = int'(ModeDpcm);
  localparam int CandDataW = $bits(sch_tag_t) + QpW + 1 + DistW + CostW;
  localparam int CodeDataW = $bits(sch_tag_t) + QpW + CostW + $bits(sch_code_t);

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  for (genvar index = 0; index < Cands; index++) begin : g_input
    if (CAND_PRESENT[index] && index != CandDpcm) begin : g_present
      sch_hs_chk #(
          .WIDTH(CandDataW)
      ) u_hs_chk (
          .clk(clk),
          .rst_n(rst_n),
          .valid(in_valid[index]),
          .ready(in_ready[index]),
          .data({
            in_tag[index], in_qp[index], in_offered[index], in_distortion[index], in_cost[index]
          })
      );

      // Payload hand-off: one retire per launched block, at
      // its offset 4, with code and reconstruction unchanged since offset 3.
      a_retire_at_offset :
      assert property (@(posedge clk) disable iff (!$sampled(rst_n)) retire[index] == at4)
      else $error("%m: candidate %0d retired away from offset 4", index);

      sch_code_t code_now;
      sch_blk_t  recon_now;
      sch_code_t code_last;
      sch_blk_t  recon_last;
      assign code_now  = in_code[index];
      assign recon_now = in_recon[index];

      always_ff @(posedge clk) begin
        code_last  <= code_now;
        recon_last <= recon_now;
      end

      // The copies are not reset, so the clock after a reset is left out.
      a_payload_stable :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) $past(
          rst_n
      ) && at4 |-> code_now === code_last && recon_now === recon_last)
      else $error("%m: payload of candidate %0d changed between offsets 3 and 4", index);
    end else begin : g_absent
      a_no_retire :
      assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !retire[index])
      else $error("%m: absent candidate %0d retired", index);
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

  a_outputs_in_reset :
  assert property (@(posedge clk) !rst_n |=> !rec_valid && !fb_valid)
  else $error("%m: rec or feedback valid in reset");

  // ===========================================================================
  // Launch and join
  // ===========================================================================

  a_launch_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) launch |-> loop_held)
  else $error("%m: launch without a DPCM block");

  a_launch_spacing :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) launch |=> !launch [* 3])
  else $error("%m: launches closer than four clocks");

  a_dpcm_done :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) loop_done == at6)
  else $error("%m: DPCM result not at offset 6");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) at8 |-> 32'(out_count) < OUT_DEPTH)
  else $error("%m: code queue full at a push");

  // Slots from the head, in queue order
  function automatic int slot_distance(int pointer, int head);
    return (pointer + OUT_DEPTH - head) % OUT_DEPTH;
  endfunction

  a_slot_staged :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) at4 |-> slot_distance(
      int'(stage_pointer), int'(read_pointer)
  ) >= int'(out_count))
  else $error("%m: code of W staged into slot %0d, which the coder may read", stage_pointer);

  a_slot_pushed :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) at8 |-> slot_distance(
      int'(write_pointer), int'(read_pointer)
  ) == int'(out_count) && write_pointer != stage_pointer)
  else $error("%m: slot %0d counted out of order", write_pointer);

  // Own record of the tags taken per candidate, matched at each launch, and
  // of the offered flags of the launched blocks, matched at each retire
  sch_tag_t taken_tags      [Cands][$];
  logic     taken_offered   [Cands][$];
  logic     launched_offered[Cands][$];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < Cands; index++) begin
        taken_tags[index].delete();
        taken_offered[index].delete();
        launched_offered[index].delete();
      end
    end else begin
      for (int index = 0; index < Cands; index++) begin
        if (CAND_PRESENT[index] && index != CandDpcm && in_valid[index] && in_ready[index]) begin
          taken_tags[index].push_back(in_tag[index]);
          taken_offered[index].push_back(in_offered[index]);
        end
      end
      for (int index = 0; index < Cands; index++) begin
        if (retire[index]) begin
          if (launched_offered[index].size() == 0) begin
            $error("%m: candidate %0d retired without a launched block", index);
          end else begin
            if (launched_offered[index][0] && in_code[index].mode != sch_mode_e'(index)) begin
              $error("%m: candidate %0d retires a code of mode %0d", index, in_code[index].mode);
            end
            void'(launched_offered[index].pop_front());
          end
        end
        if (launched_offered[index].size() > 2) begin
          $error("%m: candidate %0d holds %0d launched payloads", index,
                 launched_offered[index].size());
        end
      end
      if (launch) begin
        for (int index = 0; index < Cands; index++) begin
          if (CAND_PRESENT[index] && index != CandDpcm) begin
            if (taken_tags[index].size() == 0) begin
              $error("%m: launch before candidate %0d arrived", index);
            end else begin
              if (taken_tags[index][0] != taken_tags[CandMid][0]) begin
                $error("%m: candidate %0d belongs to block %0d, midpoint to %0d", index,
                       taken_tags[index][0].n, taken_tags[CandMid][0].n);
              end
            end
          end
        end
        if (taken_tags[CandMid].size() != 0 && loop_tag != taken_tags[CandMid][0]) begin
          $error("%m: DPCM block %0d of slice %0d launched with block %0d of slice %0d", loop_tag.n,
                 loop_tag.slice, taken_tags[CandMid][0].n, taken_tags[CandMid][0].slice);
        end
        for (int index = 0; index < Cands; index++) begin
          if (CAND_PRESENT[index] && index != CandDpcm && taken_tags[index].size() != 0) begin
            void'(taken_tags[index].pop_front());
            launched_offered[index].push_back(taken_offered[index].pop_front());
          end
        end
      end
    end
  end

  // ===========================================================================
  // Rules
  // ===========================================================================

  for (genvar scenario = 0; scenario < 2; scenario++) begin : g_scenario
    a_one_other :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) at4 |-> $onehot(
        other_win[scenario]
    ))
    else $error("%m: best non-DPCM candidates %b", other_win[scenario]);

    a_no_dpcm_other :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) at4 |-> !other_win[scenario][CandDpcm])
    else $error("%m: DPCM among the non-DPCM candidates");
  end

  if (!SCH_HAS_BP) begin : g_no_bp
    a_no_bp :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) rec_valid |-> rec_mode != ModeBp)
    else $error("%m: block prediction chosen in a build without it");
  end

  a_cost_cap :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) at8 |-> chosen_mode inside {ModeMid, ModeTwo} || 32'(chosen_cost) <= cost_cap(
      rate_index(depth10, fmt_bpp), chosen_qp
  ))
  else $error("%m: adaptive block of %0d bits above the cost cap", chosen_cost);

  // ===========================================================================
  // Outputs
  // ===========================================================================

  a_outputs_together :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rec_valid == fb_valid && (!rec_valid || (rec_tag == fb_tag && rec_pix == fb_pix)))
  else $error("%m: rec and feedback disagree");

  a_outputs_at_offset :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) at8 |=> rec_valid)
  else $error("%m: no feedback one clock after offset 8");

  a_loop_choice :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rec_valid |-> last_dpcm == (rec_mode == ModeDpcm))
  else $error("%m: loop decision differs from the block's mode");

  a_block_qp :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rec_valid |-> (rec_mode == ModeMid && rec_qp == qp_max(
      depth10
  )) || (rec_mode == ModeTwo && rec_qp == '0) ||
      (rec_mode inside {ModeXform, ModeDpcm, ModeBp} && rec_qp <= qp_max(
      depth10
  )))
  else $error("%m: block QP %0d for mode %0d", rec_qp, rec_mode);

  // ===========================================================================
  // Budget and rate control
  // ===========================================================================

  // Own bits used and fullness per slice column, from the released blocks
  longint                 used      [MaxSlicesPerRow];
  longint                 full      [MaxSlicesPerRow];
  longint                 used_now;
  longint                 full_now;
  longint                 limit_now;
  int                     qp_now;
  logic   [SliceColW-1:0] col_now;
  logic   [BlockNumW-1:0] n_now;
  logic   [BlockNumW-1:0] nb_now;
  logic   [    CostW-1:0] rec_cost;

  always_ff @(posedge clk) begin
    if (at8) begin
      rec_cost <= chosen_cost;
    end
  end

  always_comb begin
    col_now = rec_tag.slice_col;
    n_now = rec_tag.n;
    nb_now = rec_tag.nb;
    used_now = (n_now == '0) ? 0 : used[col_now];
    used_now = used_now + longint'(rec_cost);
    full_now = (n_now == '0) ? longint'(fmt_reserve_t) : full[col_now];
    full_now = full_now + longint'(rec_cost) - 16 * longint'(fmt_bpp);
    if (full_now < -32768) full_now = -32768;
    if (full_now > 32767) full_now = 32767;
    limit_now = longint'(fmt_budget) - longint'(fmt_reserve_t) -
        longint'(fmt_reserve_f) * (longint'(nb_now) - longint'(n_now) - 1);
    qp_now = 0;
    for (int entry = 1; entry < QpTableEntries; entry++) begin
      if (full_now >= longint'(qpt[entry].th)) qp_now++;
    end
    qp_now = int'(qpt[qp_now].qp);
    if (qp_now > int'(qp_max(depth10))) qp_now = int'(qp_max(depth10));
  end

  always_ff @(posedge clk) begin
    if (rst_n && rec_valid) begin
      used[col_now] <= used_now;
      full[col_now] <= full_now;
    end
  end

  a_slice_budget :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rec_valid |-> used_now <= limit_now)
  else $error("%m: slice %0d uses %0d bits, limit %0d", rec_tag.slice, used_now, limit_now);

  a_qp_ahead :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rec_valid |-> 32'(fb_qp_ahead) == qp_now)
  else $error("%m: QP ahead %0d, own rate control gives %0d", fb_qp_ahead, qp_now);

  a_slice_column :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rec_valid |-> 32'(rec_tag.slice_col) < MaxSlicesPerRow)
  else $error("%m: slice column %0d", rec_tag.slice_col);

endmodule
