// =============================================================================
// sch_dec_out.sv : block-to-raster reorder and colour output
// =============================================================================

module sch_dec_out
  import sch_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1
) (
    input logic           clk,
    input logic           rst_n,
          sch_pix_if.dst  pix,
          sch_cfg_if.dst  cfg,
          sch_ctl_if.dout ctl,
          sch_axis_if.src m_axis
);

  // One ring word holds one line of a block (eight pixels). The ring holds
  // three lines, because line 1 of a block row is still being read while the
  // next row writes its own line 1, and is rounded up to a power of two so the
  // pointers wrap by themselves.
  localparam int RingLines = 3;
  localparam int RingSlackWords = 16;
  localparam int RingWords = 2 ** $clog2(RingLines * MaxBlockCols + RingSlackWords);
  localparam int RingAddrW = $clog2(RingWords);
  localparam int RingPtrW = RingAddrW + 3;
  localparam int RingWordW = BlockW * YccW;
  localparam int BlockColsW = DimW - 3;
  localparam int BlockRowsW = DimW - 1;
  localparam int WordFifoDepth = 3;
  localparam int WordFifoCountW = $clog2(WordFifoDepth + 1);

  typedef struct packed {
    logic                 sof;
    logic                 eol;
    logic                 last;
    logic [RingWordW-1:0] pix;
  } word_t;

  localparam int WordEntryW = $bits(word_t);

  logic                  depth10;
  logic [BlockColsW-1:0] block_cols;
  logic [BlockRowsW-1:0] block_rows;
  logic [  RingPtrW-1:0] row_words;

  assign depth10    = SCH_HAS_10BIT && cfg.fmt.depth10;
  assign block_cols = cfg.fmt.frame_w[DimW-1:3];
  assign block_rows = cfg.fmt.frame_h[DimW-1:1];
  assign row_words  = RingPtrW'({block_cols, 1'b0});

  // ===========================================================================
  // Block input
  // ===========================================================================

  logic                         in_full;
  logic                         in_second;
  sch_blk_t                     in_pix;
  logic                         write_grant;
  logic                         write_want;
  logic                         in_take;

  logic        [BlockColsW-1:0] write_col;
  logic        [  RingPtrW-1:0] write_base;
  logic        [  RingPtrW-1:0] write_pos;
  logic        [  RingPtrW-1:0] read_pos;
  logic signed [  RingPtrW-1:0] write_ahead;
  logic                         write_room;

  assign write_pos   = write_base + RingPtrW'(write_col) + (in_second ? row_words >> 1 : '0);
  // a word may be overwritten once the reader has passed it
  assign write_ahead = $signed(write_pos - read_pos);
  assign write_room  = write_ahead < $signed(RingPtrW'(RingWords));
  assign write_want  = in_full && write_room;
  assign in_take     = pix.valid && pix.ready;

  // ready may rise in the clock of the final word write
  assign pix.ready   = rst_n && (!in_full || (in_second && write_grant));

  always_ff @(posedge clk) begin
    if (in_take) begin
      in_pix <= pix.pix;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_full    <= 1'b0;
      in_second  <= 1'b0;
      write_col  <= '0;
      write_base <= '0;
    end else begin
      if (write_grant) begin
        in_second <= !in_second;
        if (in_second) begin
          in_full <= 1'b0;
          if (write_col == block_cols - 1'b1) begin
            write_col  <= '0;
            write_base <= write_base + row_words;
          end else begin
            write_col <= write_col + 1'b1;
          end
        end
      end
      if (in_take) begin
        in_full <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Raster read order
  // ===========================================================================

  logic                             read_line;
  logic        [    BlockColsW-1:0] read_col;
  logic        [    BlockRowsW-1:0] read_row;
  logic        [      RingPtrW-1:0] read_base;
  logic signed [      RingPtrW-1:0] read_lead;
  logic                             read_block_done;
  logic                             read_ready;
  logic                             read_want;
  logic                             read_grant;
  logic                             read_pending;
  logic                             read_eol;
  logic                             read_last;
  logic        [WordFifoCountW-1:0] fifo_count;

  assign read_pos        = read_base + RingPtrW'(read_col) + (read_line ? row_words >> 1 : '0);
  assign read_lead       = $signed(read_pos - write_base);
  assign read_block_done = RingPtrW'(read_col) < RingPtrW'(write_col);

  // A word is present once its block has been written whole. The first block
  // row of a frame is held until the whole row is in, so that its two lines
  // leave at one beat per clock and not at the block rate.
  assign read_ready      = read_lead < 0 || (read_row != '0 && read_block_done);
  assign read_want       = read_ready && (32'(fifo_count) + 32'(read_pending) < WordFifoDepth);
  assign read_grant      = read_want;
  assign write_grant     = write_want && !read_want;
  assign read_eol        = read_col == block_cols - 1'b1;
  assign read_last       = read_eol && read_line && read_row == block_rows - 1'b1;

  logic read_sof;
  logic read_sof_q;
  logic read_eol_q;
  logic read_last_q;

  assign read_sof = read_row == '0 && !read_line && read_col == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_line    <= 1'b0;
      read_col     <= '0;
      read_row     <= '0;
      read_base    <= '0;
      read_pending <= 1'b0;
    end else begin
      read_pending <= read_grant;
      if (read_grant) begin
        if (read_eol) begin
          read_col  <= '0;
          read_line <= !read_line;
          if (read_line) begin
            read_base <= read_base + row_words;
            read_row  <= read_last ? '0 : read_row + 1'b1;
          end
        end else begin
          read_col <= read_col + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_grant) begin
      read_sof_q  <= read_sof;
      read_eol_q  <= read_eol;
      read_last_q <= read_last;
    end
  end

  // ===========================================================================
  // Ring buffer
  // ===========================================================================

  logic [RingAddrW-1:0] ram_addr;
  logic [RingWordW-1:0] ram_wdata;
  logic [RingWordW-1:0] ram_rdata;

  assign ram_addr = read_grant ? read_pos[RingAddrW-1:0] : write_pos[RingAddrW-1:0];
  assign ram_wdata = in_second ? RingWordW'(in_pix[BlockPixels-1:BlockW])
                               : RingWordW'(in_pix[BlockW-1:0]);

  sch_ram_sp #(
      .WIDTH(RingWordW),
      .DEPTH(RingWords)
  ) u_ring (
      .clk  (clk),
      .en   (read_grant || write_grant),
      .we   (write_grant),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ===========================================================================
  // Word queue and beats
  // ===========================================================================

  word_t fifo_in;
  word_t fifo_out;
  logic  fifo_in_ready;
  logic  fifo_out_valid;
  logic  fifo_out_ready;

  assign fifo_in.sof  = read_sof_q;
  assign fifo_in.eol  = read_eol_q;
  assign fifo_in.last = read_last_q;
  assign fifo_in.pix  = ram_rdata;

  sch_fifo #(
      .WIDTH(WordEntryW),
      .DEPTH(WordFifoDepth)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  logic                         beat_half;
  logic                         beat_load;
  logic                         beat_valid;
  logic                         out_last;
  sch_ycc_t [PixelsPerBeat-1:0] beat_ycc;
  logic     [        BeatW-1:0] beat_rgb;

  assign beat_load = fifo_out_valid && (!m_axis.tvalid || m_axis.tready);
  assign fifo_out_ready = beat_load && beat_half;
  assign beat_ycc       = beat_half ? fifo_out.pix[RingWordW-1:RingWordW/2]
                                    : fifo_out.pix[RingWordW/2-1:0];

  always_comb begin
    for (int p = 0; p < PixelsPerBeat; p++) begin
      beat_rgb[p*RgbW+:RgbW] = ycc_to_rgb(beat_ycc[p], depth10);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_half  <= 1'b0;
      beat_valid <= 1'b0;
      out_last   <= 1'b0;
    end else begin
      if (beat_load) begin
        beat_half  <= !beat_half;
        beat_valid <= 1'b1;
        out_last   <= beat_half && fifo_out.last;
      end else if (m_axis.tready) begin
        beat_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_load) begin
      m_axis.tdata           <= beat_rgb;
      m_axis.tuser[TuserSof] <= !beat_half && fifo_out.sof;
      m_axis.tuser[TuserEol] <= beat_half && fifo_out.eol;
    end
  end

  // The flop clears only at the edge that samples the reset, so the port is
  // gated to stay quiet in the clock that rst_n falls as well.
  assign m_axis.tvalid = rst_n && beat_valid;

  assign ctl.dec_frame_done = m_axis.tvalid && m_axis.tready && out_last;

  /* verilator lint_off UNUSEDSIGNAL */
  // the credit check keeps the queue from filling, so its ready is not needed
  logic unused_ready;
  assign unused_ready = fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
