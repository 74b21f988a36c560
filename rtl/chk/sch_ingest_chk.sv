// =============================================================================
// sch_ingest_chk.sv : ingest port, event and block tag checker
// =============================================================================

module sch_ingest_chk
  import sch_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  tvalid,
    input logic                  tready,
    input logic     [TuserW-1:0] tuser,
    input logic                  enc_en,
    input logic                  sof_allow,
    input logic                  sof_take,
    input logic                  in_drop,
    input logic                  line_short,
    input logic                  line_long,
    input logic                  sof_early,
    input logic                  cfg_refused,
    input logic                  partial_refused,
    input logic                  blk_valid,
    input logic                  blk_ready,
    input sch_tag_t              blk_tag,
    input sch_blk_t              blk_pix,
    input logic                  blk_two,
    input logic     [   QpW-1:0] blk_qp
);

  function automatic logic two_values(sch_blk_t pix);
    sch_ycc_t second;
    logic     found;
    found  = 1'b0;
    second = pix[0];
    for (int i = 1; i < BlockPixels; i++) begin
      if (pix[i] != pix[0]) begin
        if (!found) begin
          second = pix[i];
          found  = 1'b1;
        end else if (pix[i] != second) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Input port
  // ===========================================================================

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tready)
  else $error("%m: s_axis_tready high in reset");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !$isunknown(tready))
  else $error("%m: s_axis_tready unknown");

  a_take_is_sof_handshake :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) sof_take == (tvalid && tready && tuser[TuserSof]))
  else $error("%m: sof_take differs from the SOF handshake");

  a_take_allowed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) sof_take |-> sof_allow && enc_en)
  else $error("%m: SOF taken without sof_allow and ENC_EN");

  // ===========================================================================
  // Events
  // ===========================================================================

  a_events_in_reset :
  assert property (@(posedge clk) !rst_n |=> !(in_drop || line_short || line_long || sof_early ||
      cfg_refused || partial_refused))
  else $error("%m: event pulse after reset");

  a_events_known :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !$isunknown(
      {in_drop, line_short, line_long, sof_early, cfg_refused, partial_refused, sof_take}
  ))
  else $error("%m: event unknown");

  a_one_refusal :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(cfg_refused && partial_refused))
  else $error("%m: both refusals at once");

  // ===========================================================================
  // Block output
  // ===========================================================================

  sch_hs_chk #(
      .WIDTH($bits(sch_tag_t) + $bits(sch_blk_t) + 1 + QpW)
  ) u_blk_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(blk_valid),
      .ready(blk_ready),
      .data ({blk_tag, blk_pix, blk_two, blk_qp})
  );

  a_two_flag :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) blk_valid |-> blk_two == two_values(
      blk_pix
  ))
  else $error("%m: two flag %b disagrees with the pixels", blk_two);

  a_tag_column :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) blk_valid |-> blk_tag.col < blk_tag.slice_blocks && blk_tag.seg_first == (blk_tag.col == '0) &&
      blk_tag.seg_last == (blk_tag.col == blk_tag.slice_blocks - 1'b1))
  else
    $error(
        "%m: column %0d of %0d with flags %b%b",
        blk_tag.col,
        blk_tag.slice_blocks,
        blk_tag.seg_first,
        blk_tag.seg_last
    );

  a_tag_number :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) blk_valid |-> 32'(blk_tag.n) == 32'(blk_tag.row) * 32'(blk_tag.slice_blocks) + 32'(blk_tag.col)
      && blk_tag.n < blk_tag.nb && blk_tag.slice_last == (blk_tag.n == blk_tag.nb - 1'b1))
  else
    $error(
        "%m: block %0d of %0d in row %0d column %0d",
        blk_tag.n,
        blk_tag.nb,
        blk_tag.row,
        blk_tag.col
    );

  a_tag_flags :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) blk_valid |-> (!blk_tag.frame_last || blk_tag.row_last) &&
      (!blk_tag.row_last || blk_tag.slice_last) && (!blk_tag.slice_last || blk_tag.seg_last))
  else $error("%m: end flags out of order");

  // consecutive blocks inside a segment
  logic                 have_previous;
  logic                 previous_seg_last;
  logic [SliceIdxW-1:0] previous_slice;
  logic [BlockColW-1:0] previous_col;
  logic [BlockRowW-1:0] previous_row;
  logic [BlockNumW-1:0] previous_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have_previous <= 1'b0;
    end else if (blk_valid && blk_ready) begin
      have_previous     <= !blk_tag.frame_last;
      previous_seg_last <= blk_tag.seg_last;
      previous_slice    <= blk_tag.slice;
      previous_col      <= blk_tag.col;
      previous_row      <= blk_tag.row;
      previous_n        <= blk_tag.n;
    end
  end

  a_segment_step :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) blk_valid && have_previous && !previous_seg_last |-> blk_tag.slice == previous_slice &&
      blk_tag.col == previous_col + 1'b1 && blk_tag.n == previous_n + 1'b1 &&
      blk_tag.row == previous_row)
  else $error("%m: block does not follow its left neighbour");

  a_segment_start :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) blk_valid && have_previous && previous_seg_last |-> blk_tag.seg_first)
  else $error("%m: segment does not start at column 0");

endmodule
