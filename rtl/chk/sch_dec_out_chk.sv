// =============================================================================
// sch_dec_out_chk.sv : raster output framing checker
// =============================================================================

module sch_dec_out_chk
  import sch_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [  DimW-1:0] frame_w,
    input logic [  DimW-1:0] frame_h,
    input logic              depth10,
    input logic              pix_valid,
    input logic              pix_ready,
    input logic [ BeatW-1:0] tdata,
    input logic [TuserW-1:0] tuser,
    input logic              tvalid,
    input logic              tready,
    input logic              dec_frame_done,
    input logic              write_grant,
    input logic              write_room,
    input logic              read_grant,
    input logic              read_ready
);

  sch_hs_chk #(
      .WIDTH(BeatW + TuserW)
  ) u_axis_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(tvalid),
      .ready(tready),
      .data ({tdata, tuser})
  );

  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !pix_ready)
  else $error("%m: pix ready high in reset");

  a_port_shared :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !(write_grant && read_grant) && (!write_grant || write_room) && (!read_grant || read_ready))
  else $error("%m: ring access without room or data");

  // ===========================================================================
  // Framing
  // ===========================================================================

  logic        beat;
  int unsigned column;
  int unsigned line;
  int unsigned beats_per_line;

  assign beat           = tvalid && tready;
  assign beats_per_line = 32'(frame_w) / PixelsPerBeat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column <= 0;
      line   <= 0;
    end else if (beat) begin
      if (column + 1 == beats_per_line) begin
        column <= 0;
        line   <= (line + 1 == 32'(frame_h)) ? 0 : line + 1;
      end else begin
        column <= column + 1;
      end
    end
  end

  a_sof :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) tvalid |-> tuser[TuserSof] == (column == 0 && line == 0))
  else $error("%m: SOF %b at beat %0d of line %0d", tuser[TuserSof], column, line);

  a_eol :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) tvalid |-> tuser[TuserEol] == (column + 1 == beats_per_line))
  else $error("%m: EOL %b at beat %0d of line %0d", tuser[TuserEol], column, line);

  a_frame_done :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) dec_frame_done == (beat && column + 1 == beats_per_line && line + 1 == 32'(frame_h)))
  else $error("%m: dec_frame_done at beat %0d of line %0d", column, line);

  // ===========================================================================
  // Output against input
  // ===========================================================================

  int unsigned block_cols;
  int unsigned taken_col;
  int unsigned rows_taken;
  int unsigned rows_sent;

  assign block_cols = 32'(frame_w) / BlockW;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_col  <= 0;
      rows_taken <= 0;
      rows_sent  <= 0;
    end else begin
      if (pix_valid && pix_ready) begin
        if (taken_col + 1 == block_cols) begin
          taken_col  <= 0;
          rows_taken <= rows_taken + 1;
        end else begin
          taken_col <= taken_col + 1;
        end
      end
      if (beat && column + 1 == beats_per_line && line % 2 == 1) begin
        rows_sent <= rows_sent + 1;
      end
    end
  end

  a_first_row_whole :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) tvalid && tuser[TuserSof] |-> rows_taken > rows_sent)
  else $error("%m: frame starts before its first block row is in");

  a_beat_after_block :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) tvalid |-> rows_taken > rows_sent ||
      (rows_taken == rows_sent && taken_col > column * PixelsPerBeat / BlockW))
  else $error("%m: beat %0d of line %0d ahead of its block", column, line);

  // ===========================================================================
  // Ring reads against ring writes
  // ===========================================================================

  int unsigned written_words;
  int unsigned rows_written;
  int unsigned read_col;
  logic        read_line;
  int unsigned rows_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_words <= 0;
      rows_written  <= 0;
      read_col      <= 0;
      read_line     <= 1'b0;
      rows_read     <= 0;
    end else begin
      if (write_grant) begin
        if (written_words + 1 == 2 * block_cols) begin
          written_words <= 0;
          rows_written  <= rows_written + 1;
        end else begin
          written_words <= written_words + 1;
        end
      end
      if (read_grant) begin
        if (read_col + 1 == block_cols) begin
          read_col  <= 0;
          read_line <= !read_line;
          if (read_line) begin
            rows_read <= rows_read + 1;
          end
        end else begin
          read_col <= read_col + 1;
        end
      end
    end
  end

  // both words of a block are written before either is read
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) read_grant |-> rows_written > rows_read ||
      (rows_written == rows_read && written_words >= 2 * (read_col + 1)))
  else $error("%m: ring word read before its block was written");

  a_narrow_samples :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) tvalid && !depth10 |-> (tdata & {PixelsPerBeat * 3{2'b11, 8'h00}}) == '0)
  else $error("%m: 8-bit beat with upper sample bits set");

endmodule
