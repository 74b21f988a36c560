// =============================================================================
// sch_dec_recon_tb.sv : reconstruction testbench against the reference model
// =============================================================================

module sch_dec_recon_tb #(
    parameter int FRAME_W       = 128,
    parameter int FRAME_H       = 16,
    parameter int SLICE_W       = 64,
    parameter int SLICE_H       = 8,
    parameter bit DEPTH10       = 1'b0,
    parameter int BPP           = 8,
    parameter int QP_INIT       = 4,
    parameter int QP_SWEEP      = 0,
    parameter int FRAMES        = 3,
    parameter int MASK          = 31,
    parameter int CONTENT       = -1,
    parameter bit CORRUPT       = 1'b0,
    parameter bit MID_RESET     = 1'b0,
    parameter bit THROUGHPUT    = 1'b0,
    parameter bit REQUIRE_DPCM  = 1'b0,
    parameter int REQUIRE_MODES = 0,
    parameter int REQUIRE_WIDE  = 0,
    parameter int STALL         = 30,
    parameter int GAP           = 6,
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter bit SCH_HAS_BP    = 1'b1
);

  import sch_pkg::*;
  import sch_dec_parse_pkg::level_high_t;

  import "DPI-C" function int rc_frame(
    input int frame_w,
    input int frame_h,
    input int slice_w,
    input int slice_h,
    input int depth10,
    input int bpp,
    input int qp_init,
    input int qp_fixed,
    input int mask,
    input int has_bp,
    input int has_10bit,
    input int content,
    input int seed,
    input int corrupted
  );
  import "DPI-C" function int rc_field(
    input int index,
    input int field
  );
  import "DPI-C" function int rc_level(
    input int index,
    input int comp,
    input int pixel
  );
  import "DPI-C" function int rc_recon(
    input int index,
    input int pixel
  );
  import "DPI-C" function int rc_overrun();
  import "DPI-C" function int rc_bp_unsupported();

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int N = DEPTH10 ? 10 : 8;
  localparam int QpMax = 2 * N - 1;
  localparam int Spr = (FRAME_W + SLICE_W - 1) / SLICE_W;
  localparam int Sr = FRAME_H / SLICE_H;
  localparam int LastW = FRAME_W - (Spr - 1) * SLICE_W;
  localparam int Segments = SLICE_H / 2;
  localparam int FrameBlocks = FRAME_W / 8 * FRAME_H / 2;
  localparam int ErrorLimit = 10;
  localparam int BlockClocks = 4;
  // Clocks from a block's take to its output in an empty pipeline, and the
  // extra clocks allowed per block row for the window to refill
  localparam int Latency = 16;
  localparam int CycleLimit = (FRAMES + 1) * FrameBlocks * (THROUGHPUT ? 6 : 40) + 20000;

  localparam int FieldSlice = 0;
  localparam int FieldN = 1;
  localparam int FieldMode = 2;
  localparam int FieldTwo = 3;
  localparam int FieldMap = 4;
  localparam int FieldOffset = 5;
  localparam int FieldQp = 6;
  localparam int FieldBlockQp = 7;
  localparam int FieldWide = 8;
  localparam int FieldParam = 9;

  logic clk;
  logic rst_n;
  int   seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  sch_dblk_if dblk (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_pix_if dpix (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_rec_if rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if cfg ();
  sch_ctl_if ctl ();

  sch_dec_recon #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT),
      .SCH_HAS_BP   (SCH_HAS_BP)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .blk  (dblk.dst),
      .cfg  (cfg.dst),
      .ctl  (ctl.drecon),
      .pix  (dpix.src),
      .rec  (rec.src)
  );

  initial begin
    cfg.fmt         = '0;
    cfg.fmt.frame_w = DimW'(FRAME_W);
    cfg.fmt.frame_h = DimW'(FRAME_H);
    cfg.fmt.slice_w = DimW'(SLICE_W);
    cfg.fmt.slice_h = DimW'(SLICE_H);
    cfg.fmt.depth10 = DEPTH10;
    cfg.fmt.bpp     = 4'(BPP);
    cfg.fmt.qp_init = QpW'(QP_INIT);
    cfg.fmt.spr     = SliceColW'(Spr);
    cfg.fmt.last_w  = DimW'(LastW);
    cfg.win         = '0;
    cfg.qpt         = '0;
    cfg.lambda      = '0;
  end

  // ===========================================================================
  // Watchdog and errors
  // ===========================================================================

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned taken = 0;
  int unsigned checked = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= CycleLimit) begin
      $display("FAIL sch_dec_recon_tb: watchdog at cycle %0d, %0d blocks taken, %0d checked",
               cycle, taken, checked);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_dec_recon_tb: cycle %0d: %s", cycle, message);
    $error("%s", message);
    if (errors >= ErrorLimit) $fatal(1, "too many errors");
  endtask

  // ===========================================================================
  // Expected blocks
  // ===========================================================================

  typedef struct {
    sch_tag_t       tag;
    logic [QpW-1:0] qp;
    sch_code_t      code;
    level_high_t    high;
    int             block_qp;
    bit             wide;
    sch_blk_t       pix;
  } block_t;

  block_t frame_blocks[$];
  block_t expected[$];

  function automatic int slice_width(int col);
    return col == Spr - 1 ? LastW : SLICE_W;
  endfunction

  function automatic sch_tag_t make_tag(int slice, int n);
    sch_tag_t tag;
    int col, row, blocks;
    col              = slice % Spr;
    row              = slice / Spr;
    blocks           = slice_width(col) / 8;
    tag              = '0;
    tag.slice        = SliceIdxW'(slice);
    tag.slice_col    = SliceColW'(col);
    tag.slice_row    = SliceRowW'(row);
    tag.col          = BlockColW'(n % blocks);
    tag.slice_x0     = BlockColW'(col * (SLICE_W / 8));
    tag.slice_blocks = BlockColW'(blocks);
    tag.row          = BlockRowW'(n / blocks);
    tag.n            = BlockNumW'(n);
    tag.nb           = BlockNumW'(blocks * Segments);
    tag.seg_first    = n % blocks == 0;
    tag.seg_last     = n % blocks == blocks - 1;
    tag.slice_last   = tag.seg_last && n / blocks == Segments - 1;
    tag.row_last     = tag.slice_last && col == Spr - 1;
    tag.frame_last   = tag.row_last && row == Sr - 1;
    return tag;
  endfunction

  int unsigned mode_count[NumModes];
  int unsigned edge_dpcm = 0;
  int unsigned edge_dpcm_corner = 0;
  int unsigned wide_blocks = 0;
  int unsigned wide_count[NumModes];
  int unsigned overrun_frames = 0;
  int unsigned bp_frames = 0;
  int unsigned qp_seen = 0;

  // Parsed fields that reconstruction does not read are random.
  function automatic void load_frame(int frame);
    int count, qp_fixed, content;
    frame_blocks.delete();
    qp_fixed = QP_SWEEP ? frame % (QpMax + 1) : -1;
    content = CONTENT >= 0 ? CONTENT : (frame + seed) % 5;
    count = rc_frame(
        FRAME_W,
        FRAME_H,
        SLICE_W,
        SLICE_H,
        int'(DEPTH10),
        BPP,
        QP_INIT,
        qp_fixed,
        MASK,
        int'(SCH_HAS_BP),
        int'(SCH_HAS_10BIT),
        content,
        seed * 1000 + frame,
        int'(CORRUPT)
    );
    if (count != FrameBlocks) begin
      $fatal(1, "model returned %0d blocks for a frame of %0d", count, FrameBlocks);
    end
    overrun_frames += rc_overrun();
    bp_frames += rc_bp_unsupported();
    for (int index = 0; index < count; index++) begin
      block_t block;
      block.tag = make_tag(rc_field(index, FieldSlice), rc_field(index, FieldN));
      if (index > 0 && block.tag.slice_x0 + block.tag.col
          != (frame_blocks[index-1].tag.slice_x0 + frame_blocks[index-1].tag.col + 1) % (FRAME_W / 8))
      begin
        $fatal(1, "model blocks are not in coding order at %0d", index);
      end
      block.qp           = QpW'(rc_field(index, FieldQp));
      block.block_qp     = rc_field(index, FieldBlockQp);
      block.wide         = rc_field(index, FieldWide) != 0;
      block.code         = '0;
      block.code.mode    = sch_mode_e'(rc_field(index, FieldMode));
      block.code.two     = rc_field(index, FieldTwo) != 0;
      block.code.map     = 16'(rc_field(index, FieldMap));
      block.code.offset  = 5'(rc_field(index, FieldOffset));
      block.code.pred    = 3'($urandom);
      block.code.hdr_len = HdrLenW'($urandom);
      for (int comp = 0; comp < 3; comp++) begin
        for (int i = 0; i < BlockPixels; i++) begin
          block.code.comp[comp].val[i] = ValW'(rc_level(index, comp, i));
          block.high[comp][i]          = rc_level(index, comp, i) >> ValW;
        end
        for (int g = 0; g < 4; g++) begin
          block.code.comp[comp].k[g]   = KW'($urandom);
          block.code.comp[comp].len[g] = GroupLenW'($urandom);
        end
      end
      for (int i = 0; i < BlockPixels; i++) block.pix[i] = sch_ycc_t'(rc_recon(index, i));
      mode_count[block.code.mode]++;
      if (block.code.mode == ModeDpcm && block.tag.col == '0 && block.tag.row != '0) begin
        int predictor;
        predictor = rc_field(index, FieldParam);
        edge_dpcm++;
        if (predictor >= 3 && predictor <= 6) edge_dpcm_corner++;
      end
      if (block.wide) begin
        wide_blocks++;
        wide_count[block.code.mode]++;
      end
      qp_seen |= 1 << block.qp;
      frame_blocks.push_back(block);
    end
  endfunction

  // ===========================================================================
  // Block driver
  // ===========================================================================

  bit          stall_in = 1'b0;
  int unsigned first_take = 0;
  int unsigned first_out = 0;
  int unsigned last_out = 0;

  // Inputs change at the falling edge, so ready is sampled settled and the
  // take is seen the same way in every simulator.
  task automatic drive_frame();
    @(negedge clk);
    for (int index = 0; index < frame_blocks.size(); index++) begin
      int gap;
      gap = THROUGHPUT ? 0 : ($urandom_range(99) < 50 ? 0 : $urandom_range(GAP));
      repeat (gap) @(negedge clk);
      if (stall_in) return;
      dblk.valid = 1'b1;
      dblk.tag   = frame_blocks[index].tag;
      dblk.qp    = frame_blocks[index].qp;
      dblk.cost  = CostW'($urandom);
      dblk.code  = frame_blocks[index].code;
      dblk.high  = frame_blocks[index].high;
      forever begin
        bit ready;
        ready = dblk.ready;
        @(negedge clk);
        if (ready) break;
      end
      if (taken == 0) first_take = cycle;
      expected.push_back(frame_blocks[index]);
      taken++;
      dblk.valid = 1'b0;
      dblk.tag   = sch_tag_t'({$urandom, $urandom, $urandom, $urandom});
      dblk.code  = sch_code_t'({32{$urandom}});
      dblk.high  = level_high_t'({4{$urandom}});
      if (stall_in) return;
      if (THROUGHPUT) repeat (BlockClocks - 1) @(negedge clk);
    end
  endtask

  // ===========================================================================
  // Output monitor
  // ===========================================================================

  int unsigned stall_percent;
  int unsigned rec_seen = 0;
  int unsigned bp_flags = 0;

  initial stall_percent = THROUGHPUT ? 0 : STALL;

  always @(posedge clk) begin
    dpix.ready <= rst_n && $urandom_range(99) >= stall_percent;
  end

  always @(posedge clk) begin
    if (rst_n && ctl.bp_unsupported) bp_flags++;
    if (rst_n && rec.valid) rec_seen++;
    if (rst_n && dpix.valid && dpix.ready) check_block();
  end

  function automatic string show(sch_ycc_t px);
    return $sformatf("%0d %0d %0d", px.y, $signed(px.co), $signed(px.cg));
  endfunction

  task automatic check_block();
    block_t block;
    if (expected.size() == 0) begin
      fail("output block without an input block");
      return;
    end
    block = expected.pop_front();
    checked++;
    if (dpix.tag !== block.tag) begin
      fail($sformatf(
           "block %0d tag differs (slice %0d n %0d)", checked, block.tag.slice, block.tag.n));
    end
    for (int i = 0; i < BlockPixels; i++) begin
      if (dpix.pix[i] !== block.pix[i]) begin
        fail($sformatf(
             "slice %0d block %0d mode %0d qp %0d pixel %0d is %s, expected %s",
             block.tag.slice,
             block.tag.n,
             block.code.mode,
             block.qp,
             i,
             show(
                 dpix.pix[i]
             ),
             show(
                 block.pix[i]
             )
             ));
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && rec.valid) begin
      int want;
      want = rec.mode == ModeMid ? QpMax : (rec.mode == ModeTwo ? 0 : -1);
      if (want >= 0 && int'(rec.qp) != want) begin
        fail($sformatf("block qp %0d for mode %0d", rec.qp, rec.mode));
      end
    end
  end

  // ===========================================================================
  // Throughput
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && dpix.valid && dpix.ready) last_out <= cycle;
    if (rst_n && dpix.valid && first_out == 0) first_out <= cycle;
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int unsigned reset_at;
  bit          reset_done = 1'b0;

  initial begin
    dblk.valid = 1'b0;
    rst_n      = 1'b0;
    reset_at   = FrameBlocks / 3 + $urandom_range(FrameBlocks / 3);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("START sch_dec_recon_tb: %0dx%0d slices %0dx%0d depth %0d bpp %0d seed %0d", FRAME_W,
             FRAME_H, SLICE_W, SLICE_H, N, BPP, seed);

    for (int frame = 0; frame < FRAMES; frame++) begin
      load_frame(frame);
      if (MID_RESET && frame == 1) begin
        fork
          drive_frame();
          begin
            wait (taken >= reset_at);
            @(posedge clk);
            stall_in = 1'b1;
          end
        join
        $display("INFO sch_dec_recon_tb: reset after %0d blocks", taken);
        rst_n <= 1'b0;
        dblk.valid <= 1'b0;
        repeat (3) @(posedge clk);
        expected.delete();
        rst_n <= 1'b1;
        stall_in   = 1'b0;
        reset_done = 1'b1;
        @(posedge clk);
        drive_frame();
      end else begin
        drive_frame();
      end
      if (!THROUGHPUT) wait (expected.size() == 0);
    end
    wait (expected.size() == 0);
    repeat (20) @(posedge clk);

    if (MID_RESET && !reset_done) fail("the reset in mid-traffic did not happen");
    if (checked == 0) fail("no block was checked");
    if (!SCH_HAS_BP && CORRUPT && mode_count[ModeBp] != 0 && bp_flags != mode_count[ModeBp]
        && !MID_RESET) begin
      fail($sformatf("%0d block-prediction blocks raised %0d flags", mode_count[ModeBp], bp_flags));
    end
    for (int mode = 0; mode < NumModes; mode++) begin
      if (REQUIRE_MODES[mode] && mode_count[mode] == 0)
        fail($sformatf("no block of mode %0d", mode));
    end
    if (wide_blocks < REQUIRE_WIDE) begin
      fail($sformatf(
           "%0d blocks with a level above %0d bits, %0d required", wide_blocks, ValW, REQUIRE_WIDE
           ));
    end
    if (REQUIRE_WIDE > 0 && (wide_count[ModeXform] == 0 || wide_count[ModeDpcm] == 0
        || (SCH_HAS_BP && wide_count[ModeBp] == 0))) begin
      fail("a mode with Golomb-Rice levels has no block with a level above 14 bits");
    end
    if (REQUIRE_DPCM && mode_count[ModeDpcm] != FrameBlocks * FRAMES) begin
      fail($sformatf("%0d of %0d blocks are DPCM", mode_count[ModeDpcm], FrameBlocks * FRAMES));
    end
    if (THROUGHPUT) begin
      int unsigned limit;
      limit = BlockClocks * FrameBlocks * FRAMES + Latency;
      $display(
          "INFO sch_dec_recon_tb: %0d blocks in %0d cycles, %0d allowed, first block valid %0d clocks after its take",
          FrameBlocks * FRAMES, last_out - first_take + 1, limit, first_out - first_take + 1);
      if (last_out - first_take + 1 > limit) fail("throughput below one block per four clocks");
    end
    $display("INFO sch_dec_recon_tb: modes xform %0d dpcm %0d bp %0d mid %0d two %0d, qp mask %h",
             mode_count[ModeXform], mode_count[ModeDpcm], mode_count[ModeBp], mode_count[ModeMid],
             mode_count[ModeTwo], qp_seen);
    $display(
        "INFO sch_dec_recon_tb: %0d DPCM blocks at a slice's left edge below its first row, %0d of them with a predictor that reads c",
        edge_dpcm, edge_dpcm_corner);
    $display("INFO sch_dec_recon_tb: %0d overrun frames", overrun_frames);
    $display(
        "INFO sch_dec_recon_tb: %0d blocks with a level above %0d bits: xform %0d dpcm %0d bp %0d",
        wide_blocks, ValW, wide_count[ModeXform], wide_count[ModeDpcm], wide_count[ModeBp]);
    if (errors == 0) begin
      $display("PASS sch_dec_recon_tb: %0d frames, %0d blocks checked", FRAMES, checked);
    end else begin
      $display("FAIL sch_dec_recon_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
