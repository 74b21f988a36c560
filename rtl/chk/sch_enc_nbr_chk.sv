// =============================================================================
// sch_enc_nbr_chk.sv : neighbourhood store checker
// =============================================================================

module sch_enc_nbr_chk
  import sch_pkg::*;
  import sch_pred_pkg::*;
#(
    parameter bit SCH_HAS_BP = 1'b1
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              depth10,
    input logic                                              blk_valid,
    input logic                                              blk_ready,
    input sch_tag_t                                          blk_tag,
    input sch_blk_t                                          blk_pix,
    input logic                                              blk_two,
    input logic      [      QpW-1:0]                         blk_qp,
    input logic                                              fb_valid,
    input logic      [SliceIdxW-1:0]                         fb_slice,
    input logic      [SliceColW-1:0]                         fb_slice_col,
    input logic      [BlockNumW-1:0]                         fb_n,
    input logic                                              read_go,
    input logic      [BlockColW-1:0]                         read_column,
    input logic      [          1:0]                         read_offset,
    input logic                                              write_go,
    input logic      [BlockColW-1:0]                         write_column,
    input logic      [  BlockColW:0]                         row_blocks,
    input logic      [  BlockColW:0]                         row_first_x,
    input logic      [  BlockColW:0]                         row_first_next,
    input logic      [  BlockColW:0]                         row_blocks_next,
    input logic      [          5:0]                         head_outstanding,
    input logic      [          5:0]                         fb_outstanding,
    input logic      [          5:0]                         in_flight,
    input logic                                              forward_go,
    input logic                                              pred_loaded,
    input logic      [          1:0][    BlockW-1:0][YW-1:0] pred_above,
    input logic      [          3:0]                         valid,
    input logic      [          3:0]                         ready,
    input sch_tag_t                                          out_tag,
    input sch_blk_t                                          out_pix,
    input logic                                              out_two,
    input logic      [      QpW-1:0]                         out_qp,
    input logic                                              out_above_valid,
    input sch_ycc_t  [          1:0][NbrWinCols-1:0]         out_above,
    input logic      [          2:0]                         out_pred,
    input sch_kctx_t                                         out_k
);

  localparam int QpAhead = 8;
  localparam int Consumers = 4;
  localparam int CountMax = 63;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  localparam int BlkW = $bits(sch_tag_t) + $bits(sch_blk_t) + 1 + QpW;
  localparam int NbrW = BlkW + 1 + $bits(out_above) + 3 + $bits(sch_kctx_t);

  sch_hs_chk #(
      .WIDTH(BlkW)
  ) u_in_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(blk_valid),
      .ready(blk_ready),
      .data ({blk_tag, blk_pix, blk_two, blk_qp})
  );

  for (genvar index = 0; index < Consumers; index++) begin : g_out_hs
    if (index != 2 || SCH_HAS_BP) begin : g_used
      sch_hs_chk #(
          .WIDTH(NbrW)
      ) u_out_hs_chk (
          .clk  (clk),
          .rst_n(rst_n),
          .valid(valid[index]),
          .ready(ready[index]),
          .data ({out_tag, out_pix, out_two, out_qp, out_above_valid, out_above, out_pred, out_k})
      );
    end
  end

  if (!SCH_HAS_BP) begin : g_no_bp
    a_no_bp_valid :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !valid[2])
    else $error("%m: block offered to the absent block-prediction evaluator");
  end

  a_fb_known :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !$isunknown(fb_valid))
  else $error("%m: fb valid unknown");

  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) blk_ready |-> blk_valid)
  else $error("%m: block taken without valid");

  // ===========================================================================
  // Fork
  // ===========================================================================

  // every consumer takes a block before the next one is offered
  logic [Consumers-1:0] owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      owed <= (owed & ~(valid & ready)) | (blk_ready ? {1'b1, SCH_HAS_BP, 1'b1, 1'b1} : '0);
    end
  end

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) blk_ready |-> (owed & ~(valid & ready)) == '0)
  else $error("%m: a block replaced one that a consumer had not taken");

  a_offered_while_owed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) valid == owed)
  else $error("%m: valid %b differs from the blocks owed %b", valid, owed);

  // ===========================================================================
  // Output fields
  // ===========================================================================

  a_above_valid :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) valid != '0 |-> out_above_valid == (out_tag.row != '0))
  else $error("%m: above_valid does not follow the block row");

  a_pred_range :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) valid != '0 |-> out_pred != 3'd0 && (out_tag.row != '0 || out_pred == 3'd1))
  else $error("%m: predictor %0d out of range or not 1 in block row 0", out_pred);

  a_qp_range :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) valid != '0 |-> out_qp <= qp_max(
      depth10
  ))
  else $error("%m: QP %0d above QP_MAX", out_qp);

  function automatic logic k_is_default(sch_kctx_t k, logic [QpW-1:0] qp);
    for (int comp = 0; comp < 3; comp++) begin
      for (int group = 0; group < 4; group++) begin
        if (k[comp][group] != k_default(comp, qp)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_k_row0 :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) valid != '0 && out_tag.row == '0 |-> k_is_default(
      out_k, out_qp
  ))
  else $error("%m: k of block row 0 is not the default of its QP");

  // ===========================================================================
  // Feedback spacing and row geometry
  // ===========================================================================

  // The single hold register relies on the decision's launch spacing.
  logic [2:0] fb_recent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fb_recent <= '0;
    end else begin
      fb_recent <= {fb_recent[1:0], fb_valid};
    end
  end

  a_feedback_spacing :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) fb_valid |-> fb_recent == '0)
  else $error("%m: feedback pulses closer than four clocks");

  // The predictor's second stage reads the line pair above again.
  a_pred_input_held :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) $past(
      rst_n
  ) && pred_loaded |-> $stable(
      pred_above
  ))
  else $error("%m: line pair above changed under the predictor");

  a_geometry_settled :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) blk_valid |-> row_first_x == row_first_next && row_blocks == row_blocks_next)
  else $error("%m: block offered before the row geometry settled");

  // ===========================================================================
  // Coding order
  // ===========================================================================

  // Blocks sent and blocks written, counted over all columns. Each sent block
  // is remembered by the count, so that feedback can be matched to it.
  localparam int RingW = 6;

  int unsigned                 sent_count;
  int unsigned                 back_count;
  int unsigned                 written_count;
  logic        [SliceIdxW-1:0] sent_slice    [2**RingW];
  logic        [BlockNumW-1:0] sent_n        [2**RingW];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_count    <= 0;
      back_count    <= 0;
      written_count <= 0;
    end else begin
      sent_count    <= sent_count + 32'(blk_ready);
      back_count    <= back_count + 32'(fb_valid);
      written_count <= written_count + 32'(write_go);
    end
  end

  always_ff @(posedge clk) begin
    if (blk_ready) begin
      sent_slice[sent_count[RingW-1:0]] <= blk_tag.slice;
      sent_n[sent_count[RingW-1:0]]     <= blk_tag.n;
    end
  end

  // The read-ahead counts written blocks over all columns, which relies on
  // feedback in coding order across slices.
  a_feedback_coding_order :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fb_valid |-> back_count < sent_count && sent_slice[back_count[RingW-1:0]] == fb_slice &&
      sent_n[back_count[RingW-1:0]] == fb_n)
  else $error("%m: slice %0d block %0d fed back out of coding order", fb_slice, fb_n);

  a_in_flight_count :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) 32'(in_flight) == sent_count - back_count && sent_count - back_count < 2 ** RingW)
  else $error("%m: %0d blocks in flight, the counts give %0d", in_flight, sent_count - back_count);

  // ===========================================================================
  // Dependency rule
  // ===========================================================================

  // Global number of the block whose reconstruction each store column holds
  int unsigned column_block  [2**BlockColW];
  logic        column_written[2**BlockColW];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int column = 0; column < 2 ** BlockColW; column++) begin
        column_written[column] <= 1'b0;
      end
    end else if (write_go) begin
      column_written[write_column] <= 1'b1;
      column_block[write_column]   <= written_count;
    end
  end

  // A read fetches the column of the row above for the block read_offset
  // blocks after the head, which is the block a coded row before it.
  a_read_source :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) read_go |-> column_written[read_column] &&
      column_block[read_column] + 32'(row_blocks) == sent_count + 32'(read_offset))
  else
    $error(
        "%m: column %0d read for block %0d holds block %0d",
        read_column,
        sent_count + 32'(read_offset),
        column_block[read_column]
    );

  // An item taken from the hold comes from the last fed-back block.
  a_forward_source :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) forward_go |-> back_count != 0 &&
      back_count - 1 + 32'(row_blocks) == sent_count + 32'(read_offset))
  else
    $error(
        "%m: hold forwarded for block %0d holds block %0d",
        sent_count + 32'(read_offset),
        back_count - 1
    );

  // Last block of each slice column that came back on fb and that was
  // written to the line and k stores
  logic [SliceIdxW-1:0] back_slice     [MaxSlicesPerRow];
  logic [BlockNumW-1:0] back_n         [MaxSlicesPerRow];
  logic                 back_any       [MaxSlicesPerRow];
  logic [SliceIdxW-1:0] written_slice  [MaxSlicesPerRow];
  logic [BlockNumW-1:0] written_n      [MaxSlicesPerRow];
  logic                 written_any    [MaxSlicesPerRow];

  // tag of the block waiting to be written
  logic [SliceIdxW-1:0] wait_slice;
  logic [SliceColW-1:0] wait_slice_col;
  logic [BlockNumW-1:0] wait_n;

  always_ff @(posedge clk) begin
    if (fb_valid) begin
      wait_slice     <= fb_slice;
      wait_slice_col <= fb_slice_col;
      wait_n         <= fb_n;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int column = 0; column < MaxSlicesPerRow; column++) begin
        back_any[column]    <= 1'b0;
        written_any[column] <= 1'b0;
      end
    end else begin
      if (fb_valid && 32'(fb_slice_col) < MaxSlicesPerRow) begin
        back_any[fb_slice_col]   <= 1'b1;
        back_slice[fb_slice_col] <= fb_slice;
        back_n[fb_slice_col]     <= fb_n;
      end
      if (write_go && 32'(wait_slice_col) < MaxSlicesPerRow) begin
        written_any[wait_slice_col]   <= 1'b1;
        written_slice[wait_slice_col] <= wait_slice;
        written_n[wait_slice_col]     <= wait_n;
      end
    end
  end

  // last block of the row above that the head's window and k read
  function automatic int window_last(logic [BlockNumW-1:0] n, logic [BlockColW-1:0] col,
                                     logic [BlockColW-1:0] width);
    int right;
    right = int'(col) + 2 < int'(width) ? int'(col) + 2 : int'(width) - 1;
    return int'(n) - int'(col) - int'(width) + right;
  endfunction

  int head_last;
  assign head_last = window_last(blk_tag.n, blk_tag.col, blk_tag.slice_blocks);

  logic head_column_ok;
  assign head_column_ok = 32'(blk_tag.slice_col) < MaxSlicesPerRow;

  a_slice_col_range :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) blk_valid |-> head_column_ok)
  else $error("%m: slice column %0d out of range", blk_tag.slice_col);

  a_qp_after_feedback :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) blk_ready && blk_tag.n >= BlockNumW'(QpAhead) &&
      head_column_ok |-> back_any[blk_tag.slice_col] && back_slice[blk_tag.slice_col] ==
      blk_tag.slice && back_n[blk_tag.slice_col] >= blk_tag.n - BlockNumW'(QpAhead))
  else
    $error(
        "%m: slice %0d block %0d leaves before block %0d is fed back",
        blk_tag.slice,
        blk_tag.n,
        blk_tag.n - BlockNumW'(QpAhead)
    );

  // The last block of the row above may still wait for its write, since
  // its item is taken from the hold.
  a_window_at_leave :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) blk_ready && blk_tag.row != '0 && head_column_ok |-> back_any[blk_tag.slice_col] && back_slice[
      blk_tag.slice_col] == blk_tag.slice && int'(back_n[blk_tag.slice_col]) >= head_last)
  else
    $error(
        "%m: slice %0d block %0d leaves before its row above is fed back", blk_tag.slice, blk_tag.n
    );

  // Every fed-back block is written exactly once, in coding order of its
  // slice column, and only the held block waits between clocks.
  logic [1:0] waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
    end else begin
      waiting <= waiting + 2'(fb_valid) - 2'(write_go);
    end
  end

  a_write_once :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) write_go |-> waiting != '0)
  else $error("%m: store written with no fed-back block waiting");

  a_waiting_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) waiting <= 2'd1)
  else $error("%m: more than one fed-back block waits for the store");

  a_write_order :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) write_go && wait_n != '0 && 32'(wait_slice_col) < MaxSlicesPerRow &&
      written_any[wait_slice_col] &&
      written_slice[wait_slice_col] == wait_slice |-> written_n[wait_slice_col] + 1'b1 == wait_n)
  else $error("%m: slice %0d block %0d written out of order", wait_slice, wait_n);

  // The count of blocks in flight relies on each slice column coming back
  // in coding order.
  a_feedback_order :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fb_valid && 32'(fb_slice_col) < MaxSlicesPerRow && fb_n != '0 |-> back_any[fb_slice_col] &&
      back_slice[fb_slice_col] == fb_slice && back_n[fb_slice_col] + 1'b1 == fb_n)
  else $error("%m: slice %0d block %0d fed back out of order", fb_slice, fb_n);

  a_feedback_sent :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) fb_valid |-> fb_outstanding != '0)
  else $error("%m: slice column %0d fed back a block it never sent", fb_slice_col);

  a_outstanding_range :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) blk_valid |-> 32'(head_outstanding) < CountMax)
  else $error("%m: blocks in flight overflow the count");

endmodule
