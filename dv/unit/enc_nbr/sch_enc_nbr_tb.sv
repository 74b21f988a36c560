// =============================================================================
// sch_enc_nbr_tb.sv : neighbourhood store testbench
// =============================================================================

module sch_enc_nbr_tb
  import sch_pkg::*;
  import sch_pred_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter bit SCH_HAS_BP    = 1'b1,
    parameter int BLOCKS        = 20000,
    parameter bit RESETS        = 1'b1,
    parameter int FULL_RATE     = 0,
    parameter int JITTER        = 0,
    parameter bit MODEL         = 1'b0
);

  localparam int Consumers = 4;
  localparam int ToXform = 0;
  localparam int ToDpcm = 1;
  localparam int ToBp = 2;
  localparam int ToMp = 3;
  localparam int QpAhead = 8;
  localparam int FeedbackLatency = FULL_RATE == 4 ? 28 : 24;
  localparam int EvaluatorPeriod = 4;
  localparam int PhaseCycles = 700;
  localparam int ResetOdds = 9000;
  localparam int ErrorLimit = 10;
  localparam int StallLimit = 5000;
  localparam int CycleLimit = 40 * BLOCKS + 50000;
  localparam int FrameBlocksMax = 1200;
  localparam int FullRateLatency = 12;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  sch_cfg_if cfg ();
  sch_blk_if blk (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_fb_if fb (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_nbr_if nbr[3] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_blk_if mp (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sch_enc_nbr #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT),
      .SCH_HAS_BP   (SCH_HAS_BP)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .blk  (blk),
      .fb   (fb),
      .xform(nbr[ToXform]),
      .dpcm (nbr[ToDpcm]),
      .bp   (nbr[ToBp]),
      .mp   (mp)
  );

  logic [Consumers-1:0] out_valid;
  logic [Consumers-1:0] out_ready;

  for (genvar index = 0; index < 3; index++) begin : g_nbr_ports
    assign out_valid[index] = nbr[index].valid;
    assign nbr[index].ready = out_ready[index];
  end
  assign out_valid[ToMp] = mp.valid;
  assign mp.ready        = out_ready[ToMp];

  // ===========================================================================
  // Block records
  // ===========================================================================

  // Every field the store must deliver, and what the decision feeds back
  typedef struct {
    sch_tag_t                       tag;
    sch_blk_t                       pix;
    logic                           two;
    logic [QpW-1:0]                 qp_init;
    logic [QpW-1:0]                 ingest_qp;
    sch_blk_t                       recon;
    sch_kctx_t                      k_left;
    logic [QpW-1:0]                 qp_ahead;
    logic [QpW-1:0]                 qp;
    sch_kctx_t                      k;
    logic [2:0]                     pred;
    sch_ycc_t [1:0][NbrWinCols-1:0] above;
    logic [NbrWinCols-1:0]          in_slice;
  } block_t;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  import "DPI-C" function int nbr_model_min_slice_h(
    input int slice_w,
    input int depth,
    input int bpp
  );

  import "DPI-C" function int nbr_model_encode(
    input int depth,
    input int bpp,
    input int frame_w,
    input int frame_h,
    input int slice_w,
    input int slice_h,
    input int qp_init,
    input int partial,
    input int col0,
    input int col1,
    input int row0,
    input int row1,
    input int pattern,
    input int seed
  );

  import "DPI-C" function void nbr_model_block(
    input int index,
    output int slice,
    output int slice_col,
    output int n,
    output int nb,
    output int block_row,
    output int x0,
    output int width,
    output int qp,
    output int has_above,
    output int pred,
    output int k_in[12],
    output int k_out[12],
    output int qp_after8,
    output int source[16],
    output int recon[16],
    output int above[80],
    output int in_slice[40]
  );

  block_t      plan                [        $];
  int unsigned drive_index;
  int unsigned take_index          [Consumers];
  int unsigned fb_index;
  int unsigned fb_due              [        $];
  int unsigned last_fb_due;

  // ===========================================================================
  // Watchdog and bookkeeping
  // ===========================================================================

  int unsigned cycle = 0;
  int unsigned last_progress = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned frames = 0;
  int unsigned resets = 0;
  int unsigned stalls = 0;
  int unsigned above_checked = 0;
  int unsigned qp_fed_back = 0;
  int unsigned narrow_blocks = 0;
  int unsigned wide_frames = 0;
  int unsigned partial_frames = 0;
  int unsigned deferred_writes = 0;
  int unsigned late_items = 0;
  int unsigned forwarded_items = 0;
  int unsigned held_for_order = 0;
  int unsigned pred_seen           [        8];
  int unsigned rate_misses = 0;
  int unsigned traced_blocks = 0;
  int          rate_lateness = 0;
  int          first_lateness      [Consumers];
  int unsigned rate_drifts = 0;

  // With JITTER, each consumer keeps the four-clock schedule set by its first
  // take of the frame and is ready up to JITTER clocks into each slot.
  int unsigned first_take          [Consumers];
  int unsigned jitter_next         [Consumers];
  int unsigned jitter_misses = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= CycleLimit || cycle - last_progress >= StallLimit) begin
      $display("FAIL sch_enc_nbr_tb: watchdog at cycle %0d, last block taken at %0d", cycle,
               last_progress);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_enc_nbr_tb: cycle %0d: %s", cycle, message);
    $error("%s", message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "too many errors");
    end
  endtask

  function automatic bit chance(input int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  function automatic int pick(input int low, input int high);
    return low + int'($urandom() % (high - low + 1));
  endfunction

  // ===========================================================================
  // Reference arithmetic
  // ===========================================================================

  // Written from the format, apart from the package the design uses
  function automatic int top_of(input int comp, input bit depth10);
    return depth10 ? 1023 : 255;
  endfunction

  function automatic int bottom_of(input int comp, input bit depth10);
    return comp == 0 ? 0 : (depth10 ? -1023 : -255);
  endfunction

  function automatic int limit(input int value, input int comp, input bit depth10);
    if (value < bottom_of(comp, depth10)) return bottom_of(comp, depth10);
    if (value > top_of(comp, depth10)) return top_of(comp, depth10);
    return value;
  endfunction

  function automatic int predict(input int index, input int a, input int b, input int c,
                                 input bit depth10);
    int p;
    case (index)
      1: p = a;
      2: p = b;
      3: p = c;
      4: p = a + b - c;
      5: p = a + ((b - c) >>> 1);
      6: p = b + ((a - c) >>> 1);
      default: p = (a + b) >>> 1;
    endcase
    return limit(p, 0, depth10);
  endfunction

  // Predictor of a block from Y of the line pair above, columns -1 to 7
  function automatic logic [2:0] choose(input int upper[9], input int lower[9], input bit left_out,
                                        input bit depth10);
    int best;
    int best_error;
    best = 1;
    best_error = 0;
    for (int index = 1; index <= 7; index++) begin
      int total;
      total = 0;
      for (int column = 0; column < BlockW; column++) begin
        int a;
        int b;
        int c;
        int guess;
        b = upper[column+1];
        if (column == 0 && left_out) begin
          a = b;
          c = b;
        end else begin
          a = lower[column];
          c = upper[column];
        end
        guess = predict(index, a, b, c, depth10);
        total += guess > lower[column+1] ? guess - lower[column+1] : lower[column+1] - guess;
      end
      if (index == 1 || total < best_error) begin
        best = index;
        best_error = total;
      end
    end
    return 3'(best);
  endfunction

  function automatic int shift_for(input int comp, input int qp);
    return comp == 0 ? qp / 2 : (qp + 1) / 2;
  endfunction

  function automatic sch_kctx_t default_k(input int qp);
    sch_kctx_t k;
    for (int comp = 0; comp < 3; comp++) begin
      for (int group = 0; group < 4; group++) begin
        k[comp][group] = KW'(shift_for(comp, qp) >= 2 ? 0 : 2 - shift_for(comp, qp));
      end
    end
    return k;
  endfunction

  // ===========================================================================
  // Frames
  // ===========================================================================

  logic depth10;
  int   spr;
  int   slice_blocks;
  int   last_blocks;
  int   pairs;
  int   slice_rows;
  int   col_first;
  int   col_last;
  int   row_first;
  int   row_last;
  int   frame_blocks;
  int   content;

  function automatic sch_ycc_t random_pixel(input bit depth10);
    sch_ycc_t px;
    px.y  = YW'(pick(0, top_of(0, depth10)));
    px.co = CW'(pick(bottom_of(1, depth10), top_of(1, depth10)));
    px.cg = CW'(pick(bottom_of(2, depth10), top_of(2, depth10)));
    return px;
  endfunction

  // Reconstruction a decision might produce: smooth areas, edges, noise and
  // samples at both ends of the range
  function automatic sch_ycc_t recon_pixel(input int x, input int y, input int style);
    sch_ycc_t px;
    int       top;
    top = top_of(0, depth10);
    case (style)
      0: begin
        px.y  = YW'(limit((x * 3 + y * 5) % (top + 1) + pick(-2, 2), 0, depth10));
        px.co = CW'(limit(x - y + pick(-1, 1), 1, depth10));
        px.cg = CW'(limit(y - x / 2, 2, depth10));
      end
      1: return random_pixel(depth10);
      2: begin
        px.y  = YW'(((x / 3 + y) % 2 == 0) ? top : pick(0, 8));
        px.co = CW'(((x + y) % 2 == 0) ? top_of(1, depth10) : bottom_of(1, depth10));
        px.cg = CW'(pick(-3, 3));
      end
      default: begin
        px.y  = YW'(chance(50) ? 0 : top);
        px.co = CW'(chance(50) ? bottom_of(1, depth10) : top_of(1, depth10));
        px.cg = CW'(chance(50) ? bottom_of(2, depth10) : top_of(2, depth10));
      end
    endcase
    return px;
  endfunction

  function automatic sch_kctx_t random_k();
    sch_kctx_t k;
    for (int comp = 0; comp < 3; comp++) begin
      for (int group = 0; group < 4; group++) begin
        k[comp][group] = KW'(pick(0, depth10 ? 13 : 11));
      end
    end
    return k;
  endfunction

  // Narrow rows and single wide slices put the feedback on the critical
  // path, full rows of 64-pixel slices test the segment switches.
  task automatic choose_geometry();
    int shape;
    depth10 = SCH_HAS_10BIT && chance(40);
    shape   = $urandom() % 10;
    case (shape)
      0, 1: spr = MaxSlicesPerRow;
      2: spr = pick(2, MaxSlicesPerRow);
      3, 4: spr = 1;
      5: spr = pick(2, 3);
      default: spr = pick(1, MaxSlicesPerRow);
    endcase
    slice_blocks = shape >= 3 && shape <= 5 ? pick(9, 240 / spr > 40 ? 40 : 240 / spr) : 8;
    case ($urandom() % 4)
      0: last_blocks = 1;
      1: last_blocks = slice_blocks;
      default: last_blocks = pick(1, slice_blocks);
    endcase
    if (shape == 2) begin
      last_blocks = pick(1, 3);
    end
    if (spr == 1) begin
      last_blocks = slice_blocks;
    end
    pairs      = pick(1, 12);
    slice_rows = pick(1, 3);
    col_first  = 0;
    col_last   = spr - 1;
    row_first  = 0;
    row_last   = slice_rows - 1;
    if (shape == 2 && chance(50)) begin
      col_first = spr - 1;
      partial_frames++;
    end else if (chance(20)) begin
      col_first = pick(0, spr - 1);
      col_last  = pick(col_first, spr - 1);
      row_first = pick(0, slice_rows - 1);
      row_last  = pick(row_first, slice_rows - 1);
      partial_frames++;
    end

    // keep a frame to a few thousand blocks
    while ((row_last - row_first + 1) * pairs *
           ((col_last - col_first) * slice_blocks + last_blocks) > FrameBlocksMax && pairs > 1) begin
      pairs--;
    end
    content = $urandom() % 5;
  endtask

  int bpp;
  int model_blocks;

  // Slices of six lines are legal at every rate. Mode 3 is a narrow frame of
  // ten blocks a row, where the block above and two to the right lies eight
  // blocks back, as block n - 8 does for the QP. Mode 4 is a frame of nine
  // blocks a row in slices of two block rows at 10 bpp, with the feedback
  // latency of the whole encoder, where that block comes back just as its
  // column is needed.
  task automatic full_rate_geometry();
    depth10      = SCH_HAS_10BIT && chance(50);
    bpp          = depth10 ? 10 : (chance(50) ? 6 : 8);
    spr          = FULL_RATE >= 3 ? 2 : MaxSlicesPerRow;
    slice_blocks = 8;
    case (FULL_RATE)
      2, 4:    last_blocks = 1;
      3:       last_blocks = 2;
      default: last_blocks = 8;
    endcase
    pairs      = FULL_RATE == 3 ? 12 : FULL_RATE == 4 ? 2 : 3;
    slice_rows = FULL_RATE >= 3 ? 4 : 2;
    col_first  = 0;
    col_last   = spr - 1;
    row_first  = 0;
    row_last   = slice_rows - 1;
    content    = $urandom() % 5;
    if (FULL_RATE == 4) begin
      depth10 = SCH_HAS_10BIT;
      bpp     = depth10 ? 10 : 8;
    end
  endtask

  // Legal configurations only, since the model refuses the others
  task automatic model_geometry();
    int slice_h;
    choose_geometry();
    if (SCH_HAS_10BIT && chance(35)) begin
      depth10 = 1'b1;
      bpp     = 10;
    end else begin
      depth10 = 1'b0;
      bpp     = chance(50) ? 6 : 8;
    end
    slice_h = nbr_model_min_slice_h(BlockW * slice_blocks, depth10 ? 10 : 8, bpp);
    if (slice_h == 0) begin
      fail($sformatf("no legal slice height for %0d-pixel slices", BlockW * slice_blocks));
      slice_h = 2;
    end
    pairs = slice_h / 2 + pick(0, 2);
    while ((row_last - row_first + 1) * pairs *
           ((col_last - col_first) * slice_blocks + last_blocks) > 2 * FrameBlocksMax &&
           row_last > row_first) begin
      row_last--;
    end
  endtask

  function automatic logic two_valued(input sch_blk_t pix);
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

  // Source, feedback and expected fields of one block from the model's trace
  block_t model_expected[$];

  task automatic model_fill(inout block_t block, input int index);
    int     slice;
    int     slice_col;
    int     n;
    int     nb;
    int     block_row;
    int     x0;
    int     width;
    int     qp;
    int     has_above;
    int     pred;
    int     k_in      [12];
    int     k_out     [12];
    int     qp_after8;
    int     source    [16];
    int     recon     [16];
    int     above     [80];
    int     in_slice  [40];
    block_t expected;

    if (index >= model_blocks) begin
      fail($sformatf("the model traced %0d blocks, the frame has more", model_blocks));
      return;
    end
    nbr_model_block(index, slice, slice_col, n, nb, block_row, x0, width, qp, has_above, pred, k_in,
                    k_out, qp_after8, source, recon, above, in_slice);
    if (slice != int'(block.tag.slice) || slice_col != int'(block.tag.slice_col) ||
        n != int'(block.tag.n) || nb != int'(block.tag.nb) || block_row != int'(block.tag.row) ||
        x0 != BlockW * int'(block.tag.col) || width != BlockW * int'(block.tag.slice_blocks) ||
        has_above != (block.tag.row != 0)) begin
      fail($sformatf(
           "trace entry %0d is slice %0d block %0d, the ingest order gives %s",
           index,
           slice,
           n,
           describe(
               block.tag
           )
           ));
    end
    for (int i = 0; i < BlockPixels; i++) begin
      block.pix[i]   = source[i];
      block.recon[i] = recon[i];
    end
    block.two = two_valued(block.pix);
    for (int comp = 0; comp < 3; comp++) begin
      for (int group = 0; group < 4; group++) begin
        block.k_left[comp][group] = KW'(k_out[4*comp+group]);
        expected.k[comp][group]   = KW'(k_in[4*comp+group]);
      end
    end
    block.qp_ahead = QpW'(qp_after8);
    expected.qp = QpW'(qp);
    expected.pred = 3'(pred);
    for (int j = 0; j < NbrWinCols; j++) begin
      expected.in_slice[j] = in_slice[j] != 0;
      for (int line = 0; line < 2; line++) begin
        expected.above[line][j] = above[NbrWinCols*line+j];
      end
    end
    model_expected.push_back(expected);
    traced_blocks++;
  endtask

  // Blocks in coding order with their feedback and expected fields
  task automatic new_frame();
    int             first_index;
    int             index_of    [longint];
    int             style;
    logic [QpW-1:0] qp_init;
    logic           partial;

    if (FULL_RATE) begin
      full_rate_geometry();
    end else if (MODEL) begin
      model_geometry();
    end else begin
      choose_geometry();
    end
    partial = col_first != 0 || col_last != spr - 1 || row_first != 0 || row_last != slice_rows - 1;
    qp_init = QpW'(pick(0, int'(qp_max(depth10))));
    if (MODEL) begin
      model_blocks = nbr_model_encode(
          depth10 ? 10 : 8,
          bpp,
          BlockW * ((spr - 1) * slice_blocks + last_blocks),
          2 * pairs * slice_rows,
          BlockW * slice_blocks,
          2 * pairs,
          int'(qp_init),
          partial,
          col_first,
          col_last,
          row_first,
          row_last,
          pick(
              0, 4
          ),
          int'($urandom())
      );
      if (model_blocks < 0) begin
        fail("the model refused the frame");
      end
    end
    if (spr == MaxSlicesPerRow && col_first == 0 && col_last == spr - 1) begin
      wide_frames++;
    end
    cfg.fmt.depth10 = depth10;
    cfg.fmt.qp_init = qp_init;
    cfg.fmt.spr = SliceColW'(spr);
    cfg.fmt.frame_w = DimW'(BlockW * ((spr - 1) * slice_blocks + last_blocks));
    cfg.fmt.slice_w = DimW'(BlockW * slice_blocks);
    cfg.fmt.last_w = DimW'(BlockW * last_blocks);
    cfg.fmt.slice_h = DimW'(2 * pairs);
    cfg.win.partial = partial;
    cfg.win.win_col0 = SliceColW'(col_first);
    cfg.win.win_col1 = SliceColW'(col_last);
    cfg.win.win_row0 = SliceRowW'(row_first);
    cfg.win.win_row1 = SliceRowW'(row_last);

    first_index = plan.size();
    model_expected.delete();
    for (int slice_row = row_first; slice_row <= row_last; slice_row++) begin
      for (int pair = 0; pair < pairs; pair++) begin
        for (int column = col_first; column <= col_last; column++) begin
          int width;
          width = column == spr - 1 ? last_blocks : slice_blocks;
          for (int col = 0; col < width; col++) begin
            block_t block;
            block.tag              = '0;
            block.tag.slice        = SliceIdxW'(slice_row * spr + column);
            block.tag.slice_col    = SliceColW'(column);
            block.tag.slice_row    = SliceRowW'(slice_row);
            block.tag.col          = BlockColW'(col);
            block.tag.slice_x0     = BlockColW'(column * slice_blocks);
            block.tag.slice_blocks = BlockColW'(width);
            block.tag.row          = BlockRowW'(pair);
            block.tag.n            = BlockNumW'(pair * width + col);
            block.tag.nb           = BlockNumW'(pairs * width);
            block.tag.seg_first    = col == 0;
            block.tag.seg_last     = col == width - 1;
            block.tag.slice_last   = col == width - 1 && pair == pairs - 1;
            block.tag.row_last     = block.tag.slice_last && column == col_last;
            block.tag.frame_last   = block.tag.row_last && slice_row == row_last;
            for (int i = 0; i < BlockPixels; i++) begin
              block.pix[i] = random_pixel(depth10);
            end
            block.two       = 1'($urandom());
            block.qp_init   = qp_init;
            // an ingest QP that the store must ignore for QP_INIT
            block.ingest_qp = QpW'($urandom());
            style           = content == 4 ? pick(0, 3) : content;
            for (int i = 0; i < BlockPixels; i++) begin
              block.recon[i] = recon_pixel(
                  (column * slice_blocks + col) * BlockW + i % BlockW,
                  2 * (pair + slice_row * pairs) + i / BlockW,
                  style
              );
            end
            block.k_left   = random_k();
            block.qp_ahead = QpW'(pick(0, int'(qp_max(depth10))));
            if (MODEL) begin
              model_fill(block, plan.size() - first_index);
            end
            index_of[{32'(block.tag.slice), 32'(block.tag.n)}] = plan.size();
            plan.push_back(block);
          end
        end
      end
    end

    // expected fields from the blocks fed back before
    for (int index = first_index; index < plan.size(); index++) begin
      sch_tag_t tag;
      int       width;
      int       x0;
      int       upper [9];
      int       lower [9];
      tag   = plan[index].tag;
      width = int'(tag.slice_blocks);
      x0    = int'(tag.col) * BlockW;
      if (32'(tag.n) < QpAhead) begin
        plan[index].qp = plan[index].qp_init;
      end else begin
        plan[index].qp = plan[index_of[{32'(tag.slice), 32'(tag.n)-32'(QpAhead)}]].qp_ahead;
      end
      plan[index].above = '0;
      plan[index].in_slice = '0;
      if (tag.row == 0) begin
        plan[index].k    = default_k(int'(plan[index].qp));
        plan[index].pred = 3'd1;
      end else begin
        plan[index].k = plan[index_of[{32'(tag.slice), 32'(tag.n)-32'(width)}]].k_left;
        for (int j = 0; j < NbrWinCols; j++) begin
          int x;
          x = x0 - NbrWinLeft + j;
          if (x >= 0 && x < width * BlockW) begin
            int above_index;
            above_index = index_of[{
              32'(tag.slice), 32'(tag.n)-32'(tag.col)-32'(width)+32'(x/BlockW)
            }];
            plan[index].in_slice[j] = 1'b1;
            for (int line = 0; line < 2; line++) begin
              plan[index].above[line][j] = plan[above_index].recon[line*BlockW+x%BlockW];
            end
          end
        end
        for (int j = 0; j < 9; j++) begin
          upper[j] = j == 0 && tag.col == 0 ? 0 : int'(plan[index].above[0][NbrWinLeft-1+j].y);
          lower[j] = j == 0 && tag.col == 0 ? 0 : int'(plan[index].above[1][NbrWinLeft-1+j].y);
        end
        plan[index].pred = choose(upper, lower, tag.col == 0, depth10);
      end

      // the trace decides, and the reference must agree with it
      if (MODEL && index - first_index < model_expected.size()) begin
        block_t traced;
        logic   differs;
        traced = model_expected[index-first_index];
        differs = traced.qp != plan[index].qp || traced.k != plan[index].k ||
            traced.pred != plan[index].pred || traced.in_slice != plan[index].in_slice;
        for (int j = 0; j < NbrWinCols; j++) begin
          if (traced.in_slice[j] && (traced.above[0][j] != plan[index].above[0][j] ||
                                     traced.above[1][j] != plan[index].above[1][j])) begin
            differs = 1'b1;
          end
        end
        if (differs) begin
          fail($sformatf(
               "%s: model and reference differ, qp %0d/%0d predictor %0d/%0d k %h/%h",
               describe(
                   tag
               ),
               traced.qp,
               plan[index].qp,
               traced.pred,
               plan[index].pred,
               traced.k,
               plan[index].k
               ));
        end
        plan[index].qp       = traced.qp;
        plan[index].k        = traced.k;
        plan[index].pred     = traced.pred;
        plan[index].in_slice = traced.in_slice;
        plan[index].above    = traced.above;
      end
      if (tag.slice_blocks == 1) begin
        narrow_blocks++;
      end
      if (32'(tag.n) >= QpAhead) begin
        qp_fed_back++;
      end
    end
    frames++;
  endtask

  // ===========================================================================
  // Output checks
  // ===========================================================================

  function automatic string describe(input sch_tag_t tag);
    return $sformatf(
        "slice %0d block %0d (row %0d col %0d of %0d)",
        tag.slice,
        tag.n,
        tag.row,
        tag.col,
        tag.slice_blocks
    );
  endfunction

  task automatic check_take(input int consumer);
    block_t             expected;
    sch_tag_t           tag;
    sch_blk_t           pix;
    logic               two;
    logic     [QpW-1:0] qp;

    if (take_index[consumer] >= plan.size()) begin
      fail($sformatf("consumer %0d took a block that was never sent", consumer));
      return;
    end
    expected = plan[take_index[consumer]];
    take_index[consumer]++;
    if (consumer == ToMp) begin
      tag = mp.tag;
      pix = mp.pix;
      two = mp.two;
      qp  = mp.qp;
    end else begin
      case (consumer)
        ToXform: begin
          tag = nbr[ToXform].tag;
          pix = nbr[ToXform].pix;
          two = nbr[ToXform].two;
          qp  = nbr[ToXform].qp;
        end
        ToDpcm: begin
          tag = nbr[ToDpcm].tag;
          pix = nbr[ToDpcm].pix;
          two = nbr[ToDpcm].two;
          qp  = nbr[ToDpcm].qp;
        end
        default: begin
          tag = nbr[ToBp].tag;
          pix = nbr[ToBp].pix;
          two = nbr[ToBp].two;
          qp  = nbr[ToBp].qp;
        end
      endcase
    end
    if (tag !== expected.tag || pix !== expected.pix || two !== expected.two) begin
      fail($sformatf(
           "consumer %0d: %s expected, got %s%s%s",
           consumer,
           describe(
               expected.tag
           ),
           describe(
               tag
           ),
           pix !== expected.pix ? ", pixels differ" : "",
           two !== expected.two ? ", two differs" : ""
           ));
    end
    if (qp !== expected.qp) begin
      fail(
          $sformatf(
          "consumer %0d: %s qp %0d, expected %0d", consumer, describe(expected.tag), qp, expected.qp
          ));
    end
    if (consumer == ToMp) begin
      return;
    end

    // neighbourhood of the block
    begin
      logic                            above_valid;
      sch_ycc_t  [1:0][NbrWinCols-1:0] above;
      logic      [2:0]                 pred;
      sch_kctx_t                       k;
      case (consumer)
        ToXform: begin
          above_valid = nbr[ToXform].above_valid;
          above       = nbr[ToXform].above;
          pred        = nbr[ToXform].pred;
          k           = nbr[ToXform].k;
        end
        ToDpcm: begin
          above_valid = nbr[ToDpcm].above_valid;
          above       = nbr[ToDpcm].above;
          pred        = nbr[ToDpcm].pred;
          k           = nbr[ToDpcm].k;
        end
        default: begin
          above_valid = nbr[ToBp].above_valid;
          above       = nbr[ToBp].above;
          pred        = nbr[ToBp].pred;
          k           = nbr[ToBp].k;
        end
      endcase
      if (above_valid !== (expected.tag.row != 0)) begin
        fail($sformatf(
             "consumer %0d: %s above_valid %b", consumer, describe(expected.tag), above_valid));
      end
      if (pred !== expected.pred) begin
        fail($sformatf(
             "consumer %0d: %s predictor %0d, expected %0d",
             consumer,
             describe(
                 expected.tag
             ),
             pred,
             expected.pred
             ));
      end
      if (k !== expected.k) begin
        fail($sformatf(
             "consumer %0d: %s k %h, expected %h", consumer, describe(expected.tag), k, expected.k
             ));
      end
      for (int j = 0; j < NbrWinCols; j++) begin
        for (int line = 0; line < 2; line++) begin
          if (above[line][j] !== expected.above[line][j]) begin
            fail($sformatf(
                 "consumer %0d: %s line %0d window column %0d is %h, expected %h",
                 consumer,
                 describe(
                     expected.tag
                 ),
                 line,
                 j,
                 above[line][j],
                 expected.above[line][j]
                 ));
            break;
          end
        end
      end
      if (consumer == ToDpcm) begin
        pred_seen[expected.pred]++;
        if (expected.tag.row != 0) begin
          above_checked++;
        end
      end
    end
  endtask

  // ===========================================================================
  // Decision model
  // ===========================================================================

  // A block is fed back once every consumer has it, after the latency of the
  // evaluators and the decision, and in coding order.
  int unsigned last_take[Consumers];

  task automatic schedule_feedback();
    int unsigned taken_by_all;
    int unsigned due;
    taken_by_all = take_index[ToXform];
    for (int consumer = 1; consumer < Consumers; consumer++) begin
      if ((consumer != ToBp || SCH_HAS_BP) && take_index[consumer] < taken_by_all) begin
        taken_by_all = take_index[consumer];
      end
    end
    while (fb_index + fb_due.size() < taken_by_all) begin
      due = FULL_RATE ? cycle + FeedbackLatency : cycle + pick(1, FeedbackLatency);
      // the decision launches blocks at least four clocks apart
      if (due < last_fb_due + EvaluatorPeriod) begin
        due = last_fb_due + EvaluatorPeriod;
        held_for_order++;
      end
      fb_due.push_back(due);
      last_fb_due = due;
    end
  endtask

  // A generator of its own, so that the stimulus drawn by $urandom stays as
  // it was in every simulator
  logic [31:0] scramble_state = 32'd1;

  function automatic logic [1023:0] random_bits();
    logic [1023:0] bits;
    for (int word = 0; word < 32; word++) begin
      scramble_state = scramble_state * 32'd1664525 + 32'd1013904223;
      bits[32*word+:32] = scramble_state;
    end
    return bits;
  endfunction

  // The feedback fields mean nothing between pulses, so they change at random
  // there and the store must not read them.
  task automatic scramble_feedback();
    logic [1023:0] bits;
    bits        = random_bits();
    fb.tag      = bits[$bits(sch_tag_t)-1:0];
    bits        = random_bits();
    fb.pix      = bits[$bits(sch_blk_t)-1:0];
    bits        = random_bits();
    fb.k        = bits[$bits(sch_kctx_t)-1:0];
    fb.qp_ahead = bits[1023-:QpW];
  endtask

  task automatic drive_feedback();
    fb.valid = 1'b0;
    scramble_feedback();
    if (fb_due.size() != 0 && fb_due[0] <= cycle + 1) begin
      block_t block;
      void'(fb_due.pop_front());
      block = plan[fb_index];
      fb_index++;
      fb.valid    = 1'b1;
      fb.tag      = block.tag;
      fb.pix      = block.recon;
      fb.k        = block.k_left;
      fb.qp_ahead = block.qp_ahead;
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned seed;
  int unsigned valid_percent;
  int unsigned ready_percent [Consumers];
  int unsigned reset_left;

  task automatic new_phase();
    int unsigned phase;
    phase = $urandom() % 6;
    valid_percent = phase == 1 ? 30 : 100;
    for (int consumer = 0; consumer < Consumers; consumer++) begin
      case (phase)
        0, 1: ready_percent[consumer] = 100;
        2: ready_percent[consumer] = 25;
        3: ready_percent[consumer] = consumer == ToBp ? 5 : 100;
        default: ready_percent[consumer] = pick(10, 100);
      endcase
    end
  endtask

  task automatic flush();
    plan.delete();
    fb_due.delete();
    drive_index = 0;
    fb_index    = 0;
    last_fb_due = 0;
    for (int consumer = 0; consumer < Consumers; consumer++) begin
      take_index[consumer] = 0;
    end
  endtask

  // Source blocks come no faster than the ingest makes them at full rate.
  int unsigned full_rate_start;

  task automatic drive(input bit source_taken);
    logic offered;
    offered = blk.valid;
    if (reset_left != 0) begin
      reset_left--;
      rst_n     = 1'b0;
      blk.valid = 1'b0;
      fb.valid  = 1'b0;
      out_ready = '0;
      if (reset_left == 0) begin
        rst_n = 1'b1;
      end
      flush();
      for (int consumer = 0; consumer < Consumers; consumer++) begin
        last_take[consumer] = 0;
      end
      return;
    end
    if (RESETS && $urandom() % ResetOdds == 0) begin
      reset_left = 1 + $urandom() % 3;
      rst_n      = 1'b0;
      blk.valid  = 1'b0;
      fb.valid   = 1'b0;
      out_ready  = '0;
      resets++;
      flush();
      return;
    end

    // next frame once every block of the last one is fed back
    if (source_taken) begin
      drive_index++;
    end
    if (drive_index == plan.size() && fb_index == plan.size()) begin
      flush();
      new_frame();
      full_rate_start = cycle + 2;
    end

    blk.valid = 1'b0;
    if (drive_index < plan.size()) begin
      if (offered === 1'b1 && !source_taken) begin
        blk.valid = 1'b1;
      end else if (FULL_RATE) begin
        blk.valid = cycle + 1 >= full_rate_start + EvaluatorPeriod * drive_index;
      end else if (cycle + 1 >= full_rate_start) begin
        // the format reaches the store a clock before the frame's first block
        blk.valid = chance(valid_percent);
      end
      blk.tag = plan[drive_index].tag;
      blk.pix = plan[drive_index].pix;
      blk.two = plan[drive_index].two;
      blk.qp  = plan[drive_index].ingest_qp;
    end

    schedule_feedback();
    drive_feedback();

    // consumers
    for (int consumer = 0; consumer < Consumers; consumer++) begin
      if (FULL_RATE && JITTER != 0) begin
        out_ready[consumer] = take_index[consumer] == 0 ||
            cycle + 1 >= first_take[consumer] + EvaluatorPeriod * take_index[consumer] +
            jitter_next[consumer];
      end else if (FULL_RATE) begin
        out_ready[consumer] = cycle + 1 >= last_take[consumer] + EvaluatorPeriod;
      end else begin
        out_ready[consumer] = chance(ready_percent[consumer]);
      end
    end
  endtask

  // ===========================================================================
  // Main loop
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && u_dut.hold_fresh && u_dut.read_go) begin
      deferred_writes++;
    end
    if (rst_n && blk.valid && blk.tag.row != 0 && u_dut.have == 0) begin
      late_items++;
    end
    if (rst_n && u_dut.forward_go && (u_dut.move || u_dut.have != 2)) begin
      forwarded_items++;
    end
  end

  task automatic report();
    string missing;
    missing = "";
    if (RESETS && resets == 0) missing = {missing, " resets"};
    if (!FULL_RATE) begin
      if (stalls == 0) missing = {missing, " backpressure"};
      if (wide_frames == 0) missing = {missing, " 30-slice-rows"};
      if (narrow_blocks == 0) missing = {missing, " narrow-slices"};
      if (partial_frames == 0) missing = {missing, " partial-frames"};
      if (deferred_writes == 0) missing = {missing, " deferred-writes"};
      if (late_items == 0) missing = {missing, " late-items"};
      for (int index = 1; index <= 7; index++) begin
        if (pred_seen[index] == 0) missing = {missing, $sformatf(" predictor-%0d", index)};
      end
    end
    if (above_checked == 0) missing = {missing, " above"};
    if (FULL_RATE == 4 && forwarded_items == 0) missing = {missing, " forwarded-items"};
    if (MODEL && traced_blocks == 0) missing = {missing, " model-blocks"};
    if (qp_fed_back == 0) missing = {missing, " fed-back-qp"};
    if (missing != "") begin
      fail({"stimulus too weak:", missing});
    end
    if (FULL_RATE) begin
      $display("INFO sch_enc_nbr_tb: latest take %0d clocks after its source slot", rate_lateness);
    end
    if (FULL_RATE && rate_misses != 0) begin
      fail($sformatf("%0d blocks left later than four clocks a block", rate_misses));
    end
    if (FULL_RATE && rate_drifts != 0) begin
      fail($sformatf("%0d blocks left later than the first block of their frame", rate_drifts));
    end
    if (FULL_RATE && jitter_misses != 0) begin
      fail($sformatf("%0d blocks taken after their consumer's slot", jitter_misses));
    end
    $display("INFO sch_enc_nbr_tb: predictors %0d %0d %0d %0d %0d %0d %0d", pred_seen[1],
             pred_seen[2], pred_seen[3], pred_seen[4], pred_seen[5], pred_seen[6], pred_seen[7]);
    $display("INFO sch_enc_nbr_tb: %0d blocks from the model's trace", traced_blocks);
    $display(
        "INFO sch_enc_nbr_tb: %0d windows, %0d narrow blocks, %0d deferred writes, %0d late items, %0d forwarded items, %0d feedbacks held for order",
        above_checked, narrow_blocks, deferred_writes, late_items, forwarded_items, held_for_order);
    if (errors == 0) begin
      $display("PASS sch_enc_nbr_tb: %0d blocks, %0d frames, %0d resets, %0d stalled cycles",
               checked, frames, resets, stalls);
    end else begin
      $display("FAIL sch_enc_nbr_tb: %0d errors", errors);
    end
  endtask

  initial begin
    logic [Consumers-1:0] took;
    bit                   source_taken;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    scramble_state = seed;
    $display(
        "START sch_enc_nbr_tb: SCH_HAS_10BIT %0d SCH_HAS_BP %0d FULL_RATE %0d JITTER %0d seed %0d",
        SCH_HAS_10BIT, SCH_HAS_BP, FULL_RATE, JITTER, seed);

    for (int index = 0; index < 8; index++) begin
      pred_seen[index] = 0;
    end
    for (int consumer = 0; consumer < Consumers; consumer++) begin
      last_take[consumer] = 0;
    end
    cfg.fmt    = '0;
    cfg.win    = '0;
    cfg.qpt    = '0;
    cfg.lambda = '0;
    rst_n      = 1'b0;
    blk.valid  = 1'b0;
    fb.valid   = 1'b0;
    out_ready  = '0;
    reset_left = 3;
    flush();
    new_phase();

    while (checked < BLOCKS) begin
      @(posedge clk);
      took         = rst_n ? out_valid & out_ready : '0;
      source_taken = rst_n && blk.valid && blk.ready;
      if (rst_n) begin
        for (int consumer = 0; consumer < Consumers; consumer++) begin
          if (took[consumer]) begin
            if (FULL_RATE) begin
              int lateness;
              lateness = int'(cycle) - int'(full_rate_start + EvaluatorPeriod * take_index[consumer]);
              if (lateness > rate_lateness) begin
                rate_lateness = lateness;
              end
              if (lateness > FullRateLatency + JITTER) begin
                rate_misses++;
              end
              // The first block of a frame starts a segment, the slowest case, so
              // a later block taken later still has lost a clock for good. In
              // mode 4 block row 1 waits for feedback, within the latency bound.
              if (take_index[consumer] == 0) begin
                first_lateness[consumer] = lateness;
                first_take[consumer]     = cycle;
              end else if (JITTER != 0) begin
                if (cycle > first_take[consumer] + EvaluatorPeriod * take_index[consumer] + JITTER)
                    begin
                  jitter_misses++;
                end
              end else if (lateness > first_lateness[consumer] && FULL_RATE != 4) begin
                rate_drifts++;
              end
              jitter_next[consumer] = JITTER != 0 ? $urandom() % (JITTER + 1) : 0;
            end
            check_take(consumer);
            last_take[consumer] = cycle;
            last_progress = cycle;
          end
          if (out_valid[consumer] && !out_ready[consumer]) begin
            stalls++;
          end
        end
        if (took[ToDpcm]) begin
          checked++;
        end
        if (!SCH_HAS_BP && out_valid[ToBp] === 1'b1) begin
          fail("block offered to the absent block-prediction evaluator");
        end
      end
      if (!FULL_RATE && cycle % PhaseCycles == 0) begin
        new_phase();
      end
      @(negedge clk);
      drive(source_taken);
    end

    report();
    $finish;
  end

endmodule
