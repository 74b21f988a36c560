// =============================================================================
// sch_dec_parse_chk.sv : parser port and block checker
// =============================================================================

module sch_dec_parse_chk
  import sch_pkg::*;
  import sch_dec_parse_pkg::level_high_t;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic        [ BeatOffW-1:0] slice_beats,
    input logic        [SliceColW-1:0] spr,
    input logic        [     DimW-1:0] slice_h,
    input logic        [     DimW-1:0] frame_h,
    input logic        [      QpW-1:0] qp_top,
    input logic                        dec_start_allow,
    input logic                        dec_frame_start,
    input logic                        parse_overrun,
    input logic                        cmd_valid,
    input logic                        cmd_ready,
    input sch_rd_cmd_e                 cmd_type,
    input logic        [SliceIdxW-1:0] cmd_slice,
    input logic        [SliceRowW-1:0] cmd_row,
    input logic        [ BeatOffW-1:0] cmd_beat,
    input logic        [BurstLenW-1:0] cmd_len,
    input logic        [   RdTagW-1:0] cmd_tag,
    input logic                        r_ready,
    input logic                        blk_valid,
    input logic                        blk_ready,
    input sch_tag_t                    blk_tag,
    input logic        [      QpW-1:0] blk_qp,
    input logic        [    CostW-1:0] blk_cost,
    input sch_code_t                   blk_code,
    input level_high_t                 blk_high
);

  localparam int CmdW = 1 + SliceIdxW + SliceRowW + BeatOffW + BurstLenW + RdTagW;
  localparam int HighW = $bits(level_high_t);
  localparam int BlockEntryW = $bits(sch_tag_t) + QpW + CostW + $bits(sch_code_t) + HighW;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  sch_hs_chk #(
      .WIDTH(CmdW)
  ) u_cmd_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_valid),
      .ready(cmd_ready),
      .data ({cmd_type, cmd_slice, cmd_row, cmd_beat, cmd_len, cmd_tag})
  );

  sch_hs_chk #(
      .WIDTH(BlockEntryW)
  ) u_blk_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(blk_valid),
      .ready(blk_ready),
      .data ({blk_tag, blk_qp, blk_cost, blk_code, blk_high})
  );

  a_reset_r_ready :
  assert property (@(posedge clk) !rst_n |=> !r_ready)
  else $error("%m: r_ready high in reset");

  a_reset_start :
  assert property (@(posedge clk) !rst_n |-> !dec_frame_start)
  else $error("%m: frame start in reset");

  a_start_allowed :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) dec_frame_start |-> dec_start_allow)
  else $error("%m: frame start without dec_start_allow");

  a_overrun_known :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !$isunknown(parse_overrun))
  else $error("%m: parse_overrun unknown");

  // ===========================================================================
  // Read commands
  // ===========================================================================

  a_read_budget :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_valid && cmd_type == RdData |-> 32'(cmd_beat) + 32'(cmd_len) < 32'(slice_beats))
  else $error("%m: read of beats %0d+%0d past %0d", cmd_beat, cmd_len, slice_beats);

  a_read_column :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_valid && cmd_type == RdData |-> 32'(cmd_tag) < 32'(spr))
  else $error("%m: read tag %0d beyond %0d slices per row", cmd_tag, spr);

  a_read_row :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_valid |-> 32'(cmd_row) * 32'(slice_h) < 32'(frame_h))
  else $error("%m: command for slice row %0d outside the frame", cmd_row);

  a_read_slice :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_valid && cmd_type == RdData |-> 32'(cmd_slice) == 32'(cmd_row) * 32'(spr) + 32'(cmd_tag))
  else $error("%m: slice %0d does not match row %0d column %0d", cmd_slice, cmd_row, cmd_tag);

  // ===========================================================================
  // Blocks
  // ===========================================================================

  logic [CostW-1:0] length_sum;
  logic             header_ok;

  always_comb begin
    length_sum = CostW'(blk_code.hdr_len);
    for (int comp = 0; comp < 3; comp++) begin
      for (int g = 0; g < 4; g++) begin
        length_sum = length_sum + CostW'(blk_code.comp[comp].len[g]);
      end
    end
    case (blk_code.mode)
      ModeXform, ModeDpcm: header_ok = blk_code.hdr_len == HdrLenW'(2);
      ModeBp: header_ok = blk_code.hdr_len == HdrLenW'(7);
      ModeMid: header_ok = blk_code.hdr_len == HdrLenW'(3);
      ModeTwo: header_ok = blk_code.hdr_len == (blk_code.two ? HdrLenW'(20) : HdrLenW'(4));
      default: header_ok = 1'b0;
    endcase
  end

  a_block_cost :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) blk_valid |-> blk_cost == length_sum)
  else $error("%m: cost %0d is not the sum of lengths %0d", blk_cost, length_sum);

  a_block_header :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) blk_valid |-> header_ok)
  else $error("%m: mode %0d with header length %0d", blk_code.mode, blk_code.hdr_len);

  a_block_position :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) blk_valid |-> blk_tag.n < blk_tag.nb && blk_tag.col < blk_tag.slice_blocks &&
      32'(blk_tag.slice_col) < 32'(spr))
  else
    $error(
        "%m: block %0d of %0d, column %0d of %0d",
        blk_tag.n,
        blk_tag.nb,
        blk_tag.col,
        blk_tag.slice_blocks
    );

  a_block_flags :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) blk_valid |-> blk_tag.seg_last == (blk_tag.col == blk_tag.slice_blocks - 1'b1) &&
      blk_tag.seg_first == (blk_tag.col == '0) &&
      blk_tag.slice_last == (blk_tag.n == blk_tag.nb - 1'b1) &&
      (!blk_tag.row_last || blk_tag.slice_last) && (!blk_tag.frame_last || blk_tag.row_last))
  else $error("%m: inconsistent block flags");

  a_block_qp :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) blk_valid |-> blk_qp <= qp_top)
  else $error("%m: block qp %0d above QP_MAX", blk_qp);

  // consecutive blocks follow the coding order of the frame
  logic [SliceIdxW-1:0] last_slice;
  logic [BlockColW-1:0] last_col;
  logic                 last_seg;
  logic                 seen_block;

  always_ff @(posedge clk) begin
    if (!rst_n || dec_frame_start) begin
      seen_block <= 1'b0;
    end else if (blk_valid && blk_ready) begin
      seen_block <= !blk_tag.frame_last;
      last_slice <= blk_tag.slice;
      last_col   <= blk_tag.col;
      last_seg   <= blk_tag.seg_last;
    end
  end

  a_block_order :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) blk_valid && seen_block |-> (last_seg ? blk_tag.col == '0 :
                                  blk_tag.col == last_col + 1'b1 && blk_tag.slice == last_slice))
  else $error("%m: block out of order after slice %0d column %0d", last_slice, last_col);

endmodule
