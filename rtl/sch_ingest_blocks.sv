// =============================================================================
// sch_ingest_blocks.sv : block reader, tags and block queue
// =============================================================================

module sch_ingest_blocks
  import sch_pkg::*;
  import sch_ingest_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  sch_ingest_geom_t                 geom,
    input  logic                             start,
    input  logic             [      QpW-1:0] qp,
    input  logic                             read_slot,
    input  logic             [ RingPtrW-1:0] write_ptr,
    input  logic             [RingWordW-1:0] read_data,
    output logic                             read_enable,
    output logic             [RingAddrW-1:0] read_addr,
    output logic             [ RingPtrW-1:0] free_ptr,
    output logic                             busy,
           sch_blk_if.src                    blk
);

  localparam int FifoCountW = $clog2(BlockFifoDepth + 1);
  localparam int InFlightW = $clog2(BlockFifoDepth + 1);
  localparam int FifoW = $bits(sch_ingest_blk_t);

  // reader position
  logic                             active;
  logic                             second_line;
  logic            [  RingPtrW-1:0] line0_ptr;
  logic            [  RingPtrW-1:0] line1_ptr;
  logic            [  RingPtrW-1:0] written_ahead;
  logic                             available;
  logic                             credit;
  logic                             issue_first;
  logic                             issue_second;
  logic                             pair_end;
  logic                             frame_done;

  // block position
  logic            [ BlockColW-1:0] column;
  logic            [ BlockRowW-1:0] pair;
  logic            [ SliceColW-1:0] slice_col;
  logic            [ SliceRowW-1:0] slice_row;
  logic            [ BlockColW-1:0] col;
  logic            [ BlockColW-1:0] slice_x0;
  logic            [ SliceIdxW-1:0] slice;
  logic            [ SliceIdxW-1:0] row_slice_first;
  logic            [ BlockRowW-1:0] row;
  logic            [ BlockNumW-1:0] row_n_full;
  logic            [ BlockNumW-1:0] row_n_last;
  logic                             narrow;
  logic            [ BlockColW-1:0] segment_blocks;
  logic                             segment_end;
  logic                             slice_row_end;
  logic            [       QpW-1:0] frame_qp;
  sch_tag_t                         tag_now;
  sch_tag_t                         tag_held;

  // read pipeline
  logic                             capture_first;
  logic                             capture_second;
  logic            [ RingWordW-1:0] line0_data;
  logic                             block_valid;
  sch_tag_t                         block_tag;
  sch_blk_t                         block_pix;
  logic                             block_two;
  logic            [ InFlightW-1:0] in_flight;

  // queue
  sch_ingest_blk_t                  fifo_in;
  sch_ingest_blk_t                  fifo_out;
  // The credit count keeps the queue from filling. Its ready is watched only
  // by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [FifoCountW-1:0] fifo_count;

  // ===========================================================================
  // Read issue
  // ===========================================================================

  // A block is read once line 1 of its column is in the ring. Its two words
  // go out on consecutive read slots, four clocks a block.
  assign written_ahead = write_ptr - line1_ptr;
  assign available     = !written_ahead[RingPtrW-1] && written_ahead != '0;
  assign credit        = 32'(in_flight) + 32'(fifo_count) < BlockFifoDepth;
  assign issue_first   = read_slot && active && !second_line && available && credit;
  assign issue_second  = read_slot && second_line;

  assign read_enable   = issue_first || issue_second;
  assign read_addr     = second_line ? line1_ptr[RingAddrW-1:0] : line0_ptr[RingAddrW-1:0];

  // words behind line 0 of the current column are free
  assign free_ptr      = line0_ptr;
  assign busy          = active;

  assign pair_end      = column == geom.words_last;
  assign frame_done    = pair_end && pair == geom.pairs_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active      <= 1'b0;
      second_line <= 1'b0;
      line0_ptr   <= '0;
      line1_ptr   <= '0;
    end else if (start) begin
      active    <= 1'b1;
      line1_ptr <= line0_ptr + RingPtrW'(geom.words);
    end else if (issue_first) begin
      second_line <= 1'b1;
    end else if (issue_second) begin
      second_line <= 1'b0;
      if (pair_end) begin
        line0_ptr <= line1_ptr + 1'b1;
        line1_ptr <= line1_ptr + 1'b1 + RingPtrW'(geom.words);
        active    <= !frame_done;
      end else begin
        line0_ptr <= line0_ptr + 1'b1;
        line1_ptr <= line1_ptr + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Block position and tag
  // ===========================================================================

  assign narrow         = slice_col == geom.col_last_frame;
  assign segment_blocks = narrow ? geom.blocks_last : geom.blocks_full;
  assign segment_end    = col == segment_blocks - 1'b1;
  assign slice_row_end  = row == geom.rows_last;

  always_comb begin
    tag_now.slice        = slice;
    tag_now.slice_col    = slice_col;
    tag_now.slice_row    = slice_row;
    tag_now.col          = col;
    tag_now.slice_x0     = slice_x0;
    tag_now.slice_blocks = segment_blocks;
    tag_now.row          = row;
    tag_now.n            = (narrow ? row_n_last : row_n_full) + BlockNumW'(col);
    tag_now.nb           = narrow ? geom.nb_last : geom.nb_full;
    tag_now.seg_first    = col == '0;
    tag_now.seg_last     = segment_end;
    tag_now.slice_last   = segment_end && slice_row_end;
    tag_now.row_last     = pair_end && slice_row_end;
    tag_now.frame_last   = frame_done;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column          <= '0;
      pair            <= '0;
      slice_col       <= '0;
      slice_row       <= '0;
      col             <= '0;
      slice_x0        <= '0;
      slice           <= '0;
      row_slice_first <= '0;
      row             <= '0;
      row_n_full      <= '0;
      row_n_last      <= '0;
      frame_qp        <= '0;
    end else if (start) begin
      column          <= '0;
      pair            <= '0;
      slice_col       <= geom.col_first;
      slice_row       <= geom.row_first;
      col             <= '0;
      slice_x0        <= geom.x0_first;
      slice           <= geom.slice_first;
      row_slice_first <= geom.slice_first;
      row             <= '0;
      row_n_full      <= '0;
      row_n_last      <= '0;
      frame_qp        <= qp;
    end else if (issue_second) begin
      if (pair_end) begin
        column    <= '0;
        pair      <= pair + 1'b1;
        slice_col <= geom.col_first;
        col       <= '0;
        slice_x0  <= geom.x0_first;
        if (slice_row_end) begin
          slice_row       <= slice_row + 1'b1;
          slice           <= row_slice_first + SliceIdxW'(geom.spr);
          row_slice_first <= row_slice_first + SliceIdxW'(geom.spr);
          row             <= '0;
          row_n_full      <= '0;
          row_n_last      <= '0;
        end else begin
          slice      <= row_slice_first;
          row        <= row + 1'b1;
          row_n_full <= row_n_full + BlockNumW'(geom.blocks_full);
          row_n_last <= row_n_last + BlockNumW'(geom.blocks_last);
        end
      end else begin
        column <= column + 1'b1;
        if (segment_end) begin
          slice_col <= slice_col + 1'b1;
          col       <= '0;
          slice_x0  <= slice_x0 + segment_blocks;
          slice     <= slice + 1'b1;
        end else begin
          col <= col + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_first) begin
      tag_held <= tag_now;
    end
  end

  // ===========================================================================
  // Read data and block assembly
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_first  <= 1'b0;
      capture_second <= 1'b0;
      block_valid    <= 1'b0;
    end else begin
      capture_first  <= issue_first;
      capture_second <= issue_second;
      block_valid    <= capture_second;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_first) begin
      line0_data <= read_data;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_second) begin
      block_pix <= {read_data, line0_data};
      block_tag <= tag_held;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + InFlightW'(issue_first) - InFlightW'(block_valid);
    end
  end

  // ===========================================================================
  // Two-value test
  // ===========================================================================

  // Color 1 is the first pixel that differs from pixel 0. The block has at
  // most two values when every pixel matches one of the two.
  always_comb begin
    logic     [BlockPixels-1:0] same_first;
    logic                       found;
    sch_ycc_t                   second;
    same_first = '0;
    found      = 1'b0;
    second     = block_pix[0];
    for (int i = 0; i < BlockPixels; i++) begin
      same_first[i] = block_pix[i] == block_pix[0];
      if (!same_first[i] && !found) begin
        second = block_pix[i];
        found  = 1'b1;
      end
    end
    block_two = 1'b1;
    for (int i = 0; i < BlockPixels; i++) begin
      if (!same_first[i] && block_pix[i] != second) begin
        block_two = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Block queue
  // ===========================================================================

  always_comb begin
    fifo_in.tag = block_tag;
    fifo_in.pix = block_pix;
    fifo_in.two = block_two;
    fifo_in.qp  = frame_qp;
  end

  sch_fifo #(
      .WIDTH(FifoW),
      .DEPTH(BlockFifoDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (block_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(blk.valid),
      .out_ready(blk.ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  assign blk.tag = fifo_out.tag;
  assign blk.pix = fifo_out.pix;
  assign blk.two = fifo_out.two;
  assign blk.qp  = fifo_out.qp;

endmodule
