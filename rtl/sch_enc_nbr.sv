// =============================================================================
// sch_enc_nbr.sv : encoder neighbourhood store
// =============================================================================

module sch_enc_nbr
  import sch_pkg::*;
  import sch_pred_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter bit SCH_HAS_BP    = 1'b1
) (
    input logic          clk,
    input logic          rst_n,
          sch_cfg_if.dst cfg,
          sch_blk_if.dst blk,
          sch_fb_if.dst  fb,
          sch_nbr_if.src xform,
          sch_nbr_if.src dpcm,
          sch_nbr_if.src bp,
          sch_blk_if.src mp
);

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int Consumers = 4;
  localparam int ToXform = 0;
  localparam int ToDpcm = 1;
  localparam int ToBp = 2;
  localparam int ToMp = 3;
  localparam logic [Consumers-1:0] ConsumerMask = SCH_HAS_BP ? 4'b1111 : 4'b1011;

  localparam int WinBlocks = NbrWinCols / BlockW;
  localparam int LineWords = 2 << BlockColW;
  localparam int QpAhead = 8;
  localparam int QpSlotW = $clog2(QpAhead);
  localparam int CountW = 6;
  localparam int ColumnW = BlockColW + 1;
  localparam int LineW = BlockW * YccW;
  localparam int SliceCols = 1 << SliceColW;
  localparam int ProductW = SliceColW + BlockColW;
  localparam int BlockShift = $clog2(BlockW);

  typedef sch_ycc_t [BlockW-1:0] line_t;
  typedef line_t [1:0] pair_t;
  typedef logic [BlockColW-1:0] column_t;
  typedef logic [ColumnW-1:0] position_t;
  typedef logic [CountW-1:0] count_t;

  logic depth10;
  assign depth10 = SCH_HAS_10BIT && cfg.fmt.depth10;

  // ===========================================================================
  // Head block
  // ===========================================================================

  sch_tag_t        head;
  column_t         head_column;
  position_t       head_x;
  logic            head_first;
  logic            head_row_last;
  logic      [1:0] head_reach;
  logic            move;

  assign head          = blk.tag;
  assign head_column   = head.slice_x0 + head.col;
  assign head_x        = position_t'(head_column);
  assign head_first    = head.seg_first;

  // last block row of the slice row
  assign head_row_last = head.n - BlockNumW'(head.col) + BlockNumW'(head.slice_blocks) == head.nb;

  // columns right of the head that its own window takes from the row above
  always_comb begin
    logic [BlockColW-1:0] right;
    right = head.slice_blocks - head.col - 1'b1;
    head_reach = head.row == '0 ? 2'd0 : right >= BlockColW'(2) ? 2'd2 : 2'(right);
  end

  // ===========================================================================
  // Row geometry
  // ===========================================================================

  // First and end column of the coded rows, registered because the format
  // is held for a frame and settles before its first block.
  logic      [BlockColW-1:0] blocks_full;
  logic      [BlockColW-1:0] blocks_last;
  logic      [BlockColW-1:0] blocks_tail;
  logic      [SliceColW-1:0] col_first;
  logic      [SliceColW-1:0] col_span;
  position_t                 row_first_next;
  position_t                 row_blocks_next;
  position_t                 row_first_x;
  position_t                 row_end_x;
  position_t                 row_blocks;

  assign blocks_full = BlockColW'(cfg.fmt.slice_w >> BlockShift);
  assign blocks_last = BlockColW'(cfg.fmt.last_w >> BlockShift);
  assign blocks_tail = cfg.win.win_col1 == cfg.fmt.spr - 1'b1 ? blocks_last : blocks_full;
  assign col_first = cfg.win.partial ? cfg.win.win_col0 : '0;
  assign col_span = cfg.win.win_col1 - cfg.win.win_col0;

  assign row_first_next = position_t'(ProductW'(col_first) * ProductW'(blocks_full));
  assign row_blocks_next = cfg.win.partial ?
      position_t'(ProductW'(col_span) * ProductW'(blocks_full) + ProductW'(blocks_tail)) :
      position_t'(cfg.fmt.frame_w >> BlockShift);

  always_ff @(posedge clk) begin
    row_first_x <= row_first_next;
    row_blocks  <= row_blocks_next;
  end

  assign row_end_x = row_first_x + row_blocks;

  // ===========================================================================
  // Blocks in flight
  // ===========================================================================

  // Counts per slice column the blocks that have left for the evaluators and
  // not yet come back on fb, for the QP of block n + 8. Blocks of one column
  // return in order. The array is sized to the whole slice column field, so
  // that no read can leave it.
  count_t outstanding[SliceCols];

  always_ff @(posedge clk) begin
    for (int column = 0; column < SliceCols; column++) begin
      if (!rst_n) begin
        outstanding[column] <= '0;
      end else begin
        outstanding[column] <= outstanding[column] +
            count_t'(move && 32'(head.slice_col) == column) -
            count_t'(fb.valid && 32'(fb.tag.slice_col) == column);
      end
    end
  end

  // Blocks sent and not yet fed back, over all columns. Feedback comes back
  // in coding order, so the block that lies k blocks before the head is back
  // once fewer than k blocks are in flight. A full count holds the head,
  // which the evaluators never reach.
  count_t in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + count_t'(move) - count_t'(fb.valid);
    end
  end

  // ===========================================================================
  // Feedback hold
  // ===========================================================================

  typedef struct packed {
    column_t   column;
    sch_blk_t  pix;
    sch_kctx_t k;
  } feedback_t;

  feedback_t hold;
  logic      hold_valid;
  logic      hold_fresh;
  logic      write_go;
  logic      write_second;

  // Feedback pulses are at least four clocks apart, and a held block starts
  // its write within three clocks of its pulse, so one hold register is
  // enough.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      hold_fresh <= 1'b0;
    end else begin
      hold_valid <= fb.valid || (hold_valid && !write_second);
      hold_fresh <= fb.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fb.valid) begin
      hold.column <= fb.tag.slice_x0 + fb.tag.col;
      hold.pix    <= fb.pix;
      hold.k      <= fb.k;
    end
  end

  // QP of block n + 8, one ring of eight per slice column
  logic [QpW-1:0] qp_store[SliceCols][QpAhead];

  always_ff @(posedge clk) begin
    if (fb.valid) begin
      qp_store[fb.tag.slice_col][fb.tag.n[QpSlotW-1:0]] <= fb.qp_ahead;
    end
  end

  // ===========================================================================
  // Read-ahead
  // ===========================================================================

  // Every block in coding order owns one item, its column of the row above.
  // The window holds the items of the blocks two before to two after the
  // head, and the head reads the item of the block two after it, so that a
  // segment start finds its first columns already read by the blocks before.
  // An item of block row 0 has nothing above and takes no read. Items past
  // the end of a slice row wait for the blocks that own them, since the next
  // frame can have other rows. An item that comes from the last fed-back
  // block is taken from the hold, so that a row under 80 pixels does not
  // wait for its write.
  logic      [1:0] have;
  logic            item_waiting;
  logic            read_second;
  logic      [1:0] fetch_offset;
  position_t       fetch_x;
  position_t       wrap_x;
  logic            fetch_wraps;
  logic            fetch_reachable;
  logic            fetch_empty;
  logic            fetch_open;
  logic            fetch_back;
  logic            fetch_forward;
  logic            fetch_want;
  logic            forward_go;
  logic            arrive;
  pair_t           arrive_item;
  column_t         fetch_column;
  logic            skip_go;
  logic            read_go;
  column_t         read_column;
  line_t           read_upper;
  pair_t           read_item;
  line_t           ram_rdata;

  // have counts the items of the head and the block after it in the window,
  // item_waiting flags the next one on the read stage.
  assign fetch_offset = have + 2'(item_waiting);
  assign fetch_x = head_x + position_t'(fetch_offset);
  assign fetch_wraps = fetch_x >= row_end_x;
  assign wrap_x = row_first_x + (fetch_x - row_end_x);
  assign fetch_reachable = !fetch_wraps || (!head_row_last && wrap_x < row_end_x);
  assign fetch_empty = !fetch_wraps && head.row == '0;
  assign fetch_column = column_t'(fetch_wraps ? wrap_x : fetch_x);
  assign fetch_back = position_t'(in_flight) + position_t'(fetch_offset) < row_blocks;
  assign fetch_forward = position_t'(in_flight) + position_t'(fetch_offset) + 1'b1 == row_blocks;

  // Older blocks than the last fed-back one are written, since pulses are
  // four clocks apart and a write ends within four clocks of its pulse.
  assign fetch_open = blk.valid && fetch_offset != 2'd3 && !read_second && fetch_reachable;
  assign forward_go = fetch_open && !fetch_empty && fetch_forward && !item_waiting;
  assign fetch_want = fetch_open && !move && (fetch_empty || (fetch_back && !fetch_forward));
  assign skip_go = fetch_want && fetch_empty;

  assign arrive = item_waiting || forward_go;
  assign arrive_item = item_waiting ? read_item : hold.pix;

  // A write waits for a read only in its first clock, so it is done before
  // the next pulse can reach the hold.
  assign write_go = !read_second && !write_second && hold_valid &&
      (!hold_fresh || !(fetch_want && !fetch_empty));
  assign read_go = !read_second && !write_second && fetch_want && !fetch_empty && !write_go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_second  <= 1'b0;
      write_second <= 1'b0;
    end else begin
      read_second  <= read_go;
      write_second <= write_go;
    end
  end

  always_ff @(posedge clk) begin
    if (read_go) begin
      read_column <= fetch_column;
    end
  end

  always_ff @(posedge clk) begin
    if (read_second) begin
      read_upper <= ram_rdata;
    end
  end

  assign read_item[0] = read_upper;
  assign read_item[1] = ram_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have         <= '0;
      item_waiting <= 1'b0;
    end else if (move) begin
      have         <= have - 1'b1 + 2'(arrive);
      item_waiting <= read_second;
    end else if (arrive && have != 2'd2) begin
      have         <= have + 1'b1;
      item_waiting <= read_second;
    end else if (skip_go && have != 2'd2) begin
      have <= have + 1'b1;
    end else begin
      item_waiting <= item_waiting || read_second || skip_go;
    end
  end

  // ===========================================================================
  // Line and k stores
  // ===========================================================================

  // Both lines of a block column sit in one RAM of 512 words, line 0 at the
  // even word. Every access takes two clocks, so one read and one write fill
  // the four clocks of a block.
  logic      [ColumnW-1:0] line_addr;
  line_t                   line_wdata;
  logic                    k_back;
  logic                    k_last_written;
  logic                    k_want;
  logic                    k_read_go;
  logic                    k_valid;
  sch_kctx_t               k_read;

  always_comb begin
    line_addr = {read_column, 1'b1};
    if (write_go) begin
      line_addr = {hold.column, 1'b0};
    end else if (write_second) begin
      line_addr = {hold.column, 1'b1};
    end else if (read_go) begin
      line_addr = {fetch_column, 1'b0};
    end
  end

  assign line_wdata = write_second ? hold.pix[BlockW+:BlockW] : hold.pix[0+:BlockW];

  sch_ram_sp #(
      .WIDTH(LineW),
      .DEPTH(LineWords)
  ) u_line (
      .clk  (clk),
      .en   (read_go || read_second || write_go || write_second),
      .we   (write_go || write_second),
      .addr (line_addr),
      .wdata(line_wdata),
      .rdata(ram_rdata)
  );

  // The k of the head comes from the block above it, one row of blocks back.
  // The last fed-back block has its k written in the first clock of its
  // write.
  assign k_back = position_t'(in_flight) + 1'b1 < row_blocks;
  assign k_last_written = position_t'(in_flight) + 1'b1 == row_blocks &&
      (!hold_valid || write_second);
  assign k_want = blk.valid && head.row != '0 && !k_valid && (k_back || k_last_written);
  assign k_read_go = k_want && !write_go;

  sch_ram_sp #(
      .WIDTH($bits(sch_kctx_t)),
      .DEPTH(1 << BlockColW)
  ) u_k_store (
      .clk  (clk),
      .en   (k_read_go || write_go),
      .we   (write_go),
      .addr (write_go ? hold.column : head_column),
      .wdata(hold.k),
      .rdata(k_read)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || move) begin
      k_valid <= 1'b0;
    end else if (k_read_go) begin
      k_valid <= 1'b1;
    end
  end

  // ===========================================================================
  // Window
  // ===========================================================================

  // Slot 3 holds the item of the head. An item that arrives while the slot
  // it belongs to is free goes straight there, otherwise it waits on the
  // read stage, or in the hold, for the move.
  pair_t [WinBlocks-1:0] window;

  always_ff @(posedge clk) begin
    if (move) begin
      window[0] <= window[1];
      window[1] <= window[2];
      window[2] <= window[3];
      window[3] <= arrive && have == 2'd1 ? arrive_item : window[4];
      if (arrive && have == 2'd2) begin
        window[4] <= arrive_item;
      end
    end else if (arrive && have == 2'd0) begin
      window[3] <= arrive_item;
    end else if (arrive && have == 2'd1) begin
      window[4] <= arrive_item;
    end
  end

  // ===========================================================================
  // DPCM predictor
  // ===========================================================================

  logic [1:0][BlockW-1:0][YW-1:0] pred_above;
  logic [1:0][    YW-1:0]         pred_left;
  logic                           pred_ready;
  logic [2:0]                     pred_pick;

  always_comb begin
    for (int line = 0; line < 2; line++) begin
      for (int column = 0; column < BlockW; column++) begin
        pred_above[line][column] = window[3][line][column].y;
      end
      pred_left[line] = window[2][line][BlockW-1].y;
    end
  end

  sch_enc_nbr_pred u_pred (
      .clk     (clk),
      .rst_n   (rst_n),
      .depth10 (depth10),
      .load    (blk.valid && have != '0),
      .clear   (move),
      .left_out(head_first),
      .above_y (pred_above),
      .left_y  (pred_left),
      .ready   (pred_ready),
      .pred    (pred_pick)
  );

  // ===========================================================================
  // QP and k of the head
  // ===========================================================================

  logic                qp_ready;
  logic      [QpW-1:0] head_qp;
  sch_kctx_t           head_k;

  assign qp_ready = head.n < BlockNumW'(QpAhead) ||
      outstanding[head.slice_col] <= count_t'(QpAhead - 1);

  assign head_qp = head.n < BlockNumW'(QpAhead) ? cfg.fmt.qp_init :
      qp_store[head.slice_col][head.n[QpSlotW-1:0]];

  always_comb begin
    for (int comp = 0; comp < 3; comp++) begin
      for (int group = 0; group < 4; group++) begin
        head_k[comp][group] = head.row == '0 ? k_default(comp, head_qp) : k_read[comp][group];
      end
    end
  end

  // ===========================================================================
  // Output register and fork
  // ===========================================================================

  logic      [Consumers-1:0]                pending;
  logic      [Consumers-1:0]                taken;
  logic                                     out_free;
  logic                                     items_ready;
  sch_tag_t                                 out_tag;
  sch_blk_t                                 out_pix;
  logic                                     out_two;
  logic      [      QpW-1:0]                out_qp;
  logic                                     out_above_valid;
  logic      [WinBlocks-1:0]                out_in_slice;
  line_t     [          1:0][WinBlocks-1:0] out_above;
  logic      [          2:0]                out_pred;
  sch_kctx_t                                out_k;

  assign taken[ToXform] = xform.ready;
  assign taken[ToDpcm] = dpcm.ready;
  assign taken[ToBp] = SCH_HAS_BP ? bp.ready : 1'b0;
  assign taken[ToMp] = mp.ready;

  // the head's own item and those right of it within its segment
  assign items_ready = have != '0 && have - 1'b1 + 2'(arrive) >= head_reach;

  assign out_free = (pending & ~taken) == '0;
  assign move = blk.valid && items_ready && pred_ready && qp_ready &&
      (head.row == '0 || k_valid) && in_flight != '1 && out_free;
  assign blk.ready = move;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (move) begin
      pending <= ConsumerMask;
    end else begin
      pending <= pending & ~taken;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      out_tag         <= head;
      out_pix         <= blk.pix;
      out_two         <= blk.two;
      out_qp          <= head_qp;
      out_above_valid <= head.row != '0;
      for (int block = 0; block < WinBlocks; block++) begin
        out_in_slice[block] <= head.row != '0 && 32'(head.col) + block >= 2 &&
            32'(head.col) + block < 32'(head.slice_blocks) + 2;
      end
      out_pred <= head.row == '0 ? 3'd1 : pred_pick;
      out_k    <= head_k;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // Columns outside the slice and block row 0 read as zero, so that RAM words
  // never written since reset, and items still arriving for later blocks,
  // stay inside the store.
  always_comb begin
    for (int line = 0; line < 2; line++) begin
      for (int block = 0; block < WinBlocks; block++) begin
        out_above[line][block] = out_in_slice[block] ? window[block][line] : '0;
      end
    end
  end

  assign xform.valid       = pending[ToXform];
  assign xform.tag         = out_tag;
  assign xform.pix         = out_pix;
  assign xform.two         = out_two;
  assign xform.qp          = out_qp;
  assign xform.above_valid = out_above_valid;
  assign xform.above       = out_above;
  assign xform.pred        = out_pred;
  assign xform.k           = out_k;

  assign dpcm.valid        = pending[ToDpcm];
  assign dpcm.tag          = out_tag;
  assign dpcm.pix          = out_pix;
  assign dpcm.two          = out_two;
  assign dpcm.qp           = out_qp;
  assign dpcm.above_valid  = out_above_valid;
  assign dpcm.above        = out_above;
  assign dpcm.pred         = out_pred;
  assign dpcm.k            = out_k;

  assign bp.valid          = pending[ToBp];
  assign bp.tag            = out_tag;
  assign bp.pix            = out_pix;
  assign bp.two            = out_two;
  assign bp.qp             = out_qp;
  assign bp.above_valid    = out_above_valid;
  assign bp.above          = out_above;
  assign bp.pred           = out_pred;
  assign bp.k              = out_k;

  assign mp.valid          = pending[ToMp];
  assign mp.tag            = out_tag;
  assign mp.pix            = out_pix;
  assign mp.two            = out_two;
  assign mp.qp             = out_qp;

endmodule
