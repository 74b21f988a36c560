// =============================================================================
// sch_dec_parse_seq.sv : block, segment and slice order of a frame
// =============================================================================

module sch_dec_parse_seq
  import sch_pkg::*;
  import sch_dec_parse_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    // the frame set is shared, so each unit reads only part of it
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t                   frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     frame_init,
    input  logic                     advance,
    output logic     [          1:0] step,
    output sch_tag_t                 tag,
    output logic                     segment_end,
    output logic     [SliceColW-1:0] col,
    output logic     [BlockRowW-1:0] seg_row,
    output logic     [SliceRowW-1:0] slice_row,
    output logic                     next_exists,
    output logic                     next_switch,
    output logic     [SliceColW-1:0] next_col,
    output logic                     next_fresh,
    output logic     [SliceRowW-1:0] next_slice_row,
    output logic                     later_exists,
    output logic     [SliceColW-1:0] later_col,
    output logic                     later_fresh,
    output logic     [SliceRowW-1:0] later_slice_row
);

  logic [BlockColW-1:0] block_col;
  logic [SliceIdxW-1:0] row_slice;
  logic [BlockColW-1:0] slice_x0;
  logic [BlockNumW-1:0] row_n_full;
  logic [BlockNumW-1:0] row_n_last;

  // position flags are kept with the counters, off the step's control path
  logic                 last_col;
  logic                 last_seg_row;
  logic                 last_slice_row;
  logic                 block_last;
  logic [BlockColW-1:0] blocks;

  assign segment_end = step == 2'd3 && block_last;

  // ===========================================================================
  // Next segment
  // ===========================================================================

  always_comb begin
    next_exists    = 1'b1;
    next_col       = '0;
    next_fresh     = 1'b0;
    next_slice_row = slice_row;
    if (!last_col) begin
      next_col   = col + 1'b1;
      next_fresh = seg_row == '0;
    end else if (last_seg_row) begin
      next_fresh     = 1'b1;
      next_slice_row = slice_row + 1'b1;
      next_exists    = !last_slice_row;
    end
    next_switch = next_col != col || next_fresh;
  end

  // ===========================================================================
  // Segment after next
  // ===========================================================================

  // It is not given with one slice per row, where the slice after next lies
  // beyond the read window, nor with two where it continues the running
  // segment, because the lookahead of that one is kept.
  logic [SliceColW:0] col_after;
  logic               wrap;

  assign col_after = {1'b0, col} + (SliceColW + 1)'(2);
  assign wrap      = col_after >= {1'b0, frame.spr};

  always_comb begin
    later_col = wrap ? SliceColW'(col_after - {1'b0, frame.spr}) : SliceColW'(col_after);
    later_fresh = wrap ? last_seg_row : seg_row == '0;
    later_slice_row = (wrap && last_seg_row) ? slice_row + 1'b1 : slice_row;
    later_exists    = frame.spr > SliceColW'(1) && !(wrap && last_seg_row && last_slice_row)
                    && !(frame.spr == SliceColW'(2) && !last_seg_row);
  end

  // ===========================================================================
  // Block tag
  // ===========================================================================

  always_comb begin
    tag              = '0;
    tag.slice        = row_slice + SliceIdxW'(col);
    tag.slice_col    = col;
    tag.slice_row    = slice_row;
    tag.col          = block_col;
    tag.slice_x0     = slice_x0;
    tag.slice_blocks = blocks;
    tag.row          = seg_row;
    tag.n            = (last_col ? row_n_last : row_n_full) + BlockNumW'(block_col);
    tag.nb           = last_col ? frame.nb_last : frame.nb_full;
    tag.seg_first    = block_col == '0;
    tag.seg_last     = block_last;
    tag.slice_last   = block_last && last_seg_row;
    tag.row_last     = block_last && last_seg_row && last_col;
    tag.frame_last   = block_last && last_seg_row && last_col && last_slice_row;
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic                 restart;
  logic                 block_end;
  logic [BlockColW-1:0] block_col_next;
  logic [SliceColW-1:0] col_next;
  logic [BlockRowW-1:0] seg_row_next;
  logic [SliceRowW-1:0] slice_row_next;
  logic [BlockColW-1:0] blocks_next;

  assign restart   = !rst_n || frame_init;
  assign block_end = advance && step == 2'd3;

  always_comb begin
    block_col_next = block_col;
    col_next       = col;
    seg_row_next   = seg_row;
    slice_row_next = slice_row;
    if (restart) begin
      block_col_next = '0;
      col_next       = '0;
      seg_row_next   = '0;
      slice_row_next = '0;
    end else if (block_end) begin
      if (!block_last) begin
        block_col_next = block_col + 1'b1;
      end else begin
        block_col_next = '0;
        if (!last_col) begin
          col_next = col + 1'b1;
        end else begin
          col_next = '0;
          if (!last_seg_row) begin
            seg_row_next = seg_row + 1'b1;
          end else begin
            seg_row_next   = '0;
            slice_row_next = slice_row + 1'b1;
          end
        end
      end
    end
    blocks_next = (col_next == frame.spr - 1'b1) ? frame.blocks_last : frame.blocks_full;
  end

  always_ff @(posedge clk) begin
    block_col      <= block_col_next;
    col            <= col_next;
    seg_row        <= seg_row_next;
    slice_row      <= slice_row_next;
    blocks         <= blocks_next;
    last_col       <= col_next == frame.spr - 1'b1;
    last_seg_row   <= seg_row_next == frame.segments - 1'b1;
    last_slice_row <= slice_row_next == frame.slice_rows - 1'b1;
    block_last     <= block_col_next == blocks_next - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (restart) begin
      step       <= '0;
      row_slice  <= '0;
      slice_x0   <= '0;
      row_n_full <= '0;
      row_n_last <= '0;
    end else if (advance) begin
      step <= step + 1'b1;
      if (step == 2'd3 && block_last) begin
        if (!last_col) begin
          slice_x0 <= slice_x0 + frame.blocks_full;
        end else begin
          slice_x0 <= '0;
          if (!last_seg_row) begin
            row_n_full <= row_n_full + BlockNumW'(frame.blocks_full);
            row_n_last <= row_n_last + BlockNumW'(frame.blocks_last);
          end else begin
            row_n_full <= '0;
            row_n_last <= '0;
            row_slice  <= row_slice + SliceIdxW'(frame.spr);
          end
        end
      end
    end
  end

endmodule
