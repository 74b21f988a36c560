// =============================================================================
// sch_mux_chk.sv : mux handshake, input, slot and burst checker
// =============================================================================

module sch_mux_chk
  import sch_pkg::*;
  import sch_mux_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter int ZERO_DEPTH    = 256,
    parameter int BALANCE_DEPTH = 24,
    parameter int HEADER_DEPTH  = 8
) (
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic                                                         step_valid,
    input logic                                                         step_ready,
    input sch_tag_t                                                     step_tag,
    input logic          [                     1:0]                     step_step,
    input logic          [          HdrMaxBits-1:0]                     step_hdr,
    input logic          [             HdrLenW-1:0]                     step_hdr_len,
    input logic          [           CompCount-1:0][  GroupMaxBits-1:0] step_data,
    input logic          [           CompCount-1:0][     GroupLenW-1:0] step_len,
    input logic                                                         fmt_depth10,
    input logic          [           SliceColW-1:0]                     fmt_spr,
    input logic          [            BeatOffW-1:0]                     fmt_slice_beats,
    input logic                                                         cmd_valid,
    input logic                                                         cmd_ready,
    input sch_wr_cmd_e                                                  cmd_type,
    input logic          [           SliceIdxW-1:0]                     cmd_slice,
    input logic          [           SliceRowW-1:0]                     cmd_row,
    input logic          [            BeatOffW-1:0]                     cmd_beat,
    input logic          [           BurstLenW-1:0]                     cmd_len,
    input logic                                                         w_valid,
    input logic                                                         w_ready,
    input logic          [            MemDataW-1:0]                     w_data,
    input logic          [            MemStrbW-1:0]                     w_strb,
    input logic                                                         w_last,
    input logic                                                         fire,
    input logic                                                         slice_end,
    input logic          [             BudgetW-1:0]                     room_after,
    input logic          [            SubCount-1:0][               1:0] complete,
    input logic          [            SubCount-1:0][     QueueCountW:0] assigned,
    input logic          [$clog2(ZERO_DEPTH+1)-1:0]                     zero_level,
    input logic          [            SubCount-1:0][   QueueCountW-1:0] push_count,
    input sch_mux_item_t [            SubCount-1:0][CompQueueDepth-1:0] push_item,
    input logic          [            SubCount-1:0][     PortWords-1:0] item_valid,
    input sch_mux_item_t [            SubCount-1:0][     PortWords-1:0] item,
    input logic          [            SubCount-1:0][   QueueCountW-1:0] item_taken
);

  localparam int StepDataW = $bits(
      sch_tag_t
  ) + 2 + HdrMaxBits + HdrLenW + CompCount * (GroupMaxBits + GroupLenW);
  localparam int CmdDataW = $bits(sch_wr_cmd_e) + SliceIdxW + SliceRowW + BeatOffW + BurstLenW;

  logic [GroupLenW-1:0] comp_step;
  logic                 out_of_slots;

  assign out_of_slots = room_after < BudgetW'(WordW);

  assign comp_step = GroupLenW'(comp_max_step(SCH_HAS_10BIT && fmt_depth10));

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  sch_hs_chk #(
      .WIDTH(StepDataW)
  ) u_step_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(step_valid),
      .ready(step_ready),
      .data ({step_tag, step_step, step_hdr, step_hdr_len, step_data, step_len})
  );

  sch_hs_chk #(
      .WIDTH(CmdDataW)
  ) u_cmd_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_valid),
      .ready(cmd_ready),
      .data ({cmd_type, cmd_slice, cmd_row, cmd_beat, cmd_len})
  );

  sch_hs_chk #(
      .WIDTH(MemDataW + MemStrbW + 1)
  ) u_w_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(w_valid),
      .ready(w_ready),
      .data ({w_data, w_strb, w_last})
  );

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !step_ready)
  else $error("%m: step ready high in reset");

  // ===========================================================================
  // Steps from the coder
  // ===========================================================================

  a_header_length :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) step_valid && step_step == 2'd0 |-> step_hdr_len <= HdrLenW'(HdrMaxBits))
  else $error("%m: header chunk of %0d bits", step_hdr_len);

  a_group_length :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) step_valid |-> step_len[0] <= comp_step && step_len[1] <= comp_step &&
      step_len[2] <= comp_step)
  else $error("%m: group longer than %0d bits", comp_step);

  a_slice_column :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) step_valid |-> step_tag.slice_col < fmt_spr && 32'(fmt_spr) <= MaxSlicesPerRow)
  else $error("%m: slice column %0d of %0d", step_tag.slice_col, fmt_spr);

  logic [1:0] next_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_step <= 2'd0;
    end else if (step_valid && step_ready) begin
      next_step <= step_step + 2'd1;
    end
  end

  a_step_order :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) step_valid && step_ready |-> step_step == next_step)
  else $error("%m: step %0d where step %0d was due", step_step, next_step);

  // ===========================================================================
  // Slot model and funnels
  // ===========================================================================

  // A word completes without a waiting slot only when the slice has run out
  // of slots, which a stream within the budget never does.
  for (genvar s = 0; s < SubCount; s++) begin : g_sub
    localparam int Depth = (s == int'(SubH)) ? HdrQueueDepth : CompQueueDepth;

    a_waiting_bound :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) fire |-> 32'(assigned[s]) <= Depth)
    else $error("%m: %0d waiting slots in substream %0d", assigned[s], s);

    a_word_has_slot :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) fire && !slice_end && 3'(complete[s]) > assigned[s] |-> out_of_slots)
    else $error("%m: substream %0d completed a word with no slot left", s);
  end

  // ===========================================================================
  // Word queues
  // ===========================================================================

  // A model of each queue checks that the combiner sees exactly the pushed
  // items, in order, and that no push finds the queue full.
  for (genvar s = 0; s < SubCount; s++) begin : g_queue
    localparam int Depth = (s == int'(SubH)) ? HEADER_DEPTH : BALANCE_DEPTH;

    sch_mux_item_t model[$];

    always @(posedge clk) begin
      if (!rst_n) begin
        model.delete();
      end else begin
        for (int w = 0; w < PortWords; w++) begin
          if (item_valid[s][w] != (model.size() > w)) begin
            $error("%m: queue %0d shows item %0d as %0d with %0d items held", s, w,
                   item_valid[s][w], model.size());
          end else if (item_valid[s][w] && item[s][w] != model[w]) begin
            $error("%m: queue %0d shows item %0d out of order", s, w);
          end
        end
        if (int'(item_taken[s]) > model.size()) begin
          $error("%m: queue %0d gives %0d items of %0d", s, item_taken[s], model.size());
        end
        for (int k = 0; k < int'(item_taken[s]) && model.size() > 0; k++) begin
          void'(model.pop_front());
        end
        for (int k = 0; k < int'(push_count[s]); k++) begin
          model.push_back(push_item[s][k]);
        end
        if (model.size() > Depth) begin
          $error("%m: queue %0d holds %0d items of %0d", s, model.size(), Depth);
        end
      end
    end
  end

  // ===========================================================================
  // Writes
  // ===========================================================================

  a_burst_in_region :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_valid && (cmd_type == WrData || cmd_type == WrZero) |-> 32'(cmd_beat) + 32'(cmd_len) + 1 <=
      32'(fmt_slice_beats))
  else
    $error(
        "%m: burst at beat %0d of %0d beats runs past %0d", cmd_beat, cmd_len + 1, fmt_slice_beats
    );

  a_zero_queue_bound :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) 32'(zero_level) <= MaxSlicesPerRow + 2)
  else $error("%m: zero queue holds %0d entries", zero_level);

endmodule
