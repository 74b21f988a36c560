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
  localparam int LineWords = 1 << BlockColW;
  localparam int QpAhead = 8;
  localparam int QpSlotW = $clog2(QpAhead);
  localparam int CountW = 6;
  localparam int LineW = BlockW * YccW;
  localparam int SliceCols = 1 << SliceColW;

  typedef sch_ycc_t [BlockW-1:0] line_t;
  typedef logic [BlockColW-1:0] column_t;
  typedef logic [CountW-1:0] count_t;

  logic depth10;
  assign depth10 = SCH_HAS_10BIT && cfg.fmt.depth10;

  // ===========================================================================
  // Head block
  // ===========================================================================

  sch_tag_t       head;
  column_t        head_column;
  logic           head_first;
  logic     [1:0] reads_needed;
  logic           move;

  assign head         = blk.tag;
  assign head_column  = head.slice_x0 + head.col;
  assign head_first   = head.seg_first;
  assign reads_needed = head_first ? 2'd3 : 2'd1;

  // ===========================================================================
  // Blocks in flight per slice column
  // ===========================================================================

  // Counts blocks that have left for the evaluators and not yet come back on
  // fb. Blocks of one column return in order, so block n of a slice has
  // n - outstanding of its own blocks back, or none while older slices drain.
  // Per-column state is sized to the whole slice column field, so that no
  // read can leave the array.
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

  // ===========================================================================
  // Feedback hold and store writes
  // ===========================================================================

  typedef struct packed {
    logic [SliceIdxW-1:0] slice;
    logic [SliceColW-1:0] slice_col;
    logic [BlockNumW-1:0] n;
    column_t              column;
    sch_blk_t             pix;
    sch_kctx_t            k;
  } feedback_t;

  feedback_t fb_now;
  feedback_t hold;
  feedback_t write_item;
  logic      hold_valid;
  logic      read_want;
  logic      read_go;
  logic      write_go;
  logic      forced;

  always_comb begin
    fb_now.slice     = fb.tag.slice;
    fb_now.slice_col = fb.tag.slice_col;
    fb_now.n         = fb.tag.n;
    fb_now.column    = fb.tag.slice_x0 + fb.tag.col;
    fb_now.pix       = fb.pix;
    fb_now.k         = fb.k;
  end

  // Reads of the head win the RAM ports, and a fed-back block waits in hold.
  // A second block arriving while one waits forces the older one in, so fb
  // never needs a ready.
  assign forced     = hold_valid && fb.valid;
  assign read_go    = read_want && !forced;
  assign write_go   = forced || ((hold_valid || fb.valid) && !read_want);
  assign write_item = hold_valid ? hold : fb_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (fb.valid && (hold_valid || read_want)) begin
      hold_valid <= 1'b1;
    end else if (write_go) begin
      hold_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fb.valid && (hold_valid || read_want)) begin
      hold <= fb_now;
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
  // Dependency rule
  // ===========================================================================

  // A block in block row r >= 1 reads the row above over columns c - 2 to
  // c + 2 of its slice. The last of them in coding order is written once at
  // most max(w - 3, c) of the column's blocks are unwritten.
  count_t                 head_outstanding;
  count_t                 head_unwritten;
  logic   [BlockColW-1:0] unwritten_limit;
  logic                   window_ready;
  logic                   qp_ready;

  assign head_outstanding = outstanding[head.slice_col];
  assign head_unwritten = head_outstanding +
      count_t'(hold_valid && hold.slice_col == head.slice_col);
  assign unwritten_limit = head.slice_blocks >= head.col + BlockColW'(3) ?
      head.slice_blocks - BlockColW'(3) : head.col;
  assign window_ready = head.row == '0 || BlockColW'(head_unwritten) <= unwritten_limit;
  assign qp_ready = head.n < BlockNumW'(QpAhead) || head_outstanding <= count_t'(QpAhead - 1);

  // ===========================================================================
  // Line and k stores
  // ===========================================================================

  logic      [1:0] reads_done;
  column_t         read_column;
  logic            read_data_valid;
  logic      [1:0] read_data_index;
  line_t     [1:0] read_line;
  line_t     [1:0] stage_line      [2];
  sch_kctx_t       k_read;

  assign read_want = blk.valid && window_ready && reads_done != reads_needed;
  assign read_column = head_first ? head_column + column_t'(reads_done) : head_column + column_t'(2);

  // A segment start reads columns c to c + 2, every other block c + 2 only.
  // One RAM per line reads both lines of a column in one clock and writes a
  // fed-back block in one clock, so a segment start fits in four clocks. A
  // single 512-word RAM would need eight accesses there.
  for (genvar line = 0; line < 2; line++) begin : g_line_store
    logic [LineW-1:0] rdata;

    sch_ram_sp #(
        .WIDTH(LineW),
        .DEPTH(LineWords)
    ) u_line (
        .clk  (clk),
        .en   (read_go || write_go),
        .we   (write_go),
        .addr (write_go ? write_item.column : read_column),
        .wdata(write_item.pix[line*BlockW+:BlockW]),
        .rdata(rdata)
    );

    assign read_line[line] = rdata;
  end

  sch_ram_sp #(
      .WIDTH($bits(sch_kctx_t)),
      .DEPTH(1 << BlockColW)
  ) u_k_store (
      .clk  (clk),
      .en   ((read_go && reads_done == '0) || write_go),
      .we   (write_go),
      .addr (write_go ? write_item.column : head_column),
      .wdata(write_item.k),
      .rdata(k_read)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || move) begin
      reads_done <= '0;
    end else if (read_go) begin
      reads_done <= reads_done + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_data_valid <= 1'b0;
    end else begin
      read_data_valid <= read_go;
    end
  end

  always_ff @(posedge clk) begin
    if (read_go) begin
      read_data_index <= reads_done;
    end
  end

  // columns c and c + 1 of a segment start; c + 2 stays on the RAM outputs
  always_ff @(posedge clk) begin
    if (read_data_valid && read_data_index != 2'd2) begin
      stage_line[read_data_index[0]] <= read_line;
    end
  end

  // ===========================================================================
  // Window
  // ===========================================================================

  line_t [1:0][WinBlocks-1:0] window;

  always_ff @(posedge clk) begin
    if (move) begin
      for (int line = 0; line < 2; line++) begin
        window[line][0] <= window[line][1];
        window[line][1] <= window[line][2];
        window[line][2] <= head_first ? stage_line[0][line] : window[line][3];
        window[line][3] <= head_first ? stage_line[1][line] : window[line][4];
        window[line][4] <= read_line[line];
      end
    end
  end

  // ===========================================================================
  // DPCM predictor
  // ===========================================================================

  logic [1:0][BlockW-1:0][YW-1:0] pred_above;
  logic [1:0][    YW-1:0]         pred_left;
  logic                           pred_load;
  logic                           pred_ready;
  logic [2:0]                     pred_pick;

  // A segment start predicts from its first read, the rest from the window
  always_comb begin
    for (int line = 0; line < 2; line++) begin
      for (int column = 0; column < BlockW; column++) begin
        pred_above[line][column] = head_first ? read_line[line][column].y :
            window[line][3][column].y;
      end
      pred_left[line] = window[line][2][BlockW-1].y;
    end
  end

  assign pred_load = blk.valid && (head_first ? read_data_valid && read_data_index == '0 : 1'b1);

  sch_enc_nbr_pred u_pred (
      .clk     (clk),
      .rst_n   (rst_n),
      .depth10 (depth10),
      .load    (pred_load),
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

  logic      [QpW-1:0] head_qp;
  sch_kctx_t           head_k;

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

  assign out_free = (pending & ~taken) == '0;
  assign move = blk.valid && reads_done == reads_needed && pred_ready && qp_ready && out_free;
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
  // never written since reset stay inside the store.
  always_comb begin
    for (int line = 0; line < 2; line++) begin
      for (int block = 0; block < WinBlocks; block++) begin
        out_above[line][block] = out_in_slice[block] ? window[line][block] : '0;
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
