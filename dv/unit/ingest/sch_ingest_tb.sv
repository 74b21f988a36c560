// =============================================================================
// sch_ingest_tb.sv : ingest testbench with framing and block reference
// =============================================================================

module sch_ingest_tb
  import sch_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter int SCENARIO      = 3,
    parameter int FRAMES        = 40
);

  localparam int ScenarioBasic = 0;
  localparam int ScenarioErrors = 1;
  localparam int ScenarioWindows = 2;
  localparam int ScenarioRandom = 3;
  localparam int ScenarioThroughput = 4;

  localparam int ErrorLimit = 10;
  localparam int CycleLimit = 3000000;
  localparam int ResetOdds = 6000;
  localparam int DrainLimit = 40000;
  localparam int NarrowLimitW = 400;
  localparam int ResetLostEvents = 2;

  logic clk;
  logic rst_n;

  sch_axis_if s_axis (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_ctl_if ctl ();
  sch_cfg_if cfg ();
  sch_blk_if blk (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sch_ingest #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .s_axis(s_axis),
      .ctl   (ctl),
      .cfg   (cfg),
      .blk   (blk)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  int unsigned cycle;

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= CycleLimit) begin
      $display("FAIL sch_ingest_tb: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  int unsigned errors = 0;

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_ingest_tb: cycle %0d: %s", cycle, message);
    $error("%s", message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "too many errors");
    end
  endtask

  function automatic int draw(int low, int high);
    return low + int'($urandom() % (high - low + 1));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  // ===========================================================================
  // Frame configurations
  // ===========================================================================

  typedef struct {
    int frame_w;
    int frame_h;
    int slice_w;
    int slice_h;
    int depth;
    int bpp;
    int qp_init;
    bit partial;
    int col0;
    int col1;
    int row0;
    int row1;
  } frame_cfg_t;

  typedef struct {
    frame_cfg_t cfg;
    bit         cfg_ok;
    bit         partial_ok;
  } job_t;

  function automatic int spr_of(frame_cfg_t c);
    return (c.frame_w + c.slice_w - 1) / c.slice_w;
  endfunction

  function automatic int last_w_of(frame_cfg_t c);
    return c.frame_w - (spr_of(c) - 1) * c.slice_w;
  endfunction

  function automatic int slice_width(frame_cfg_t c, int column);
    return (column == spr_of(c) - 1) ? last_w_of(c) : c.slice_w;
  endfunction

  function automatic int window_w(frame_cfg_t c);
    int width;
    if (!c.partial) return c.frame_w;
    width = 0;
    for (int column = c.col0; column <= c.col1; column++) begin
      width += slice_width(c, column);
    end
    return width;
  endfunction

  function automatic int window_h(frame_cfg_t c);
    return c.partial ? (c.row1 - c.row0 + 1) * c.slice_h : c.frame_h;
  endfunction

  // smallest even SLICE_H with NB (16 bpp - R_f) >= T
  function automatic int smallest_slice_h(int slice_w, int depth, int bpp);
    int reserve;
    int tail;
    reserve = (depth == 10) ? 115 : ((bpp == 6) ? 72 : 99);
    tail    = (depth == 10) ? 519 : 495;
    for (int h = 2; h < 64; h += 2) begin
      if ((slice_w / 8) * (h / 2) * (16 * bpp - reserve) >= tail) return h;
    end
    return 64;
  endfunction

  function automatic frame_cfg_t random_cfg(bit windows, int limit_w, int limit_rows);
    frame_cfg_t c;
    int         spr;
    int         last;
    int         rows;
    c.depth   = (SCH_HAS_10BIT && chance(30)) ? 10 : 8;
    c.bpp     = (c.depth == 10) ? 10 : (chance(50) ? 6 : 8);
    c.slice_w = 8 * draw(8, limit_w / 8);
    spr       = draw(1, ((limit_w - 8) / c.slice_w + 1 > 30) ? 30 : (limit_w - 8) / c.slice_w + 1);
    case (draw(
        0, 4
    ))
      0, 1: last = c.slice_w;
      2: last = 8;
      default: last = 8 * draw(1, c.slice_w / 8);
    endcase
    if (last > limit_w - (spr - 1) * c.slice_w) last = limit_w - (spr - 1) * c.slice_w;
    if (spr == 1 && last < 64) last = 64;
    c.frame_w = (spr - 1) * c.slice_w + last;
    c.slice_h = smallest_slice_h(c.slice_w, c.depth, c.bpp) + 2 * draw(0, 2);
    rows      = draw(1, limit_rows);
    c.frame_h = rows * c.slice_h;
    c.qp_init = draw(0, 2 * c.depth - 1);
    c.partial = windows && chance(50);
    c.col0    = draw(0, spr - 1);
    c.col1    = draw(c.col0, spr - 1);
    c.row0    = draw(0, rows - 1);
    c.row1    = draw(c.row0, rows - 1);
    if (!c.partial) begin
      c.col0 = 0;
      c.col1 = 0;
      c.row0 = 0;
      c.row1 = 0;
    end
    return c;
  endfunction

  function automatic frame_cfg_t fixed_cfg(int frame_w, int frame_h, int slice_w, int slice_h,
                                           int depth, int bpp);
    frame_cfg_t c;
    c.frame_w = frame_w;
    c.frame_h = frame_h;
    c.slice_w = slice_w;
    c.slice_h = slice_h;
    c.depth   = depth;
    c.bpp     = bpp;
    c.qp_init = draw(0, 2 * depth - 1);
    c.partial = 1'b0;
    c.col0    = 0;
    c.col1    = 0;
    c.row0    = 0;
    c.row1    = 0;
    return c;
  endfunction

  function automatic frame_cfg_t with_window(frame_cfg_t c, int col0, int col1, int row0, int row1);
    c.partial = 1'b1;
    c.col0    = col0;
    c.col1    = col1;
    c.row0    = row0;
    c.row1    = row1;
    return c;
  endfunction

  // ===========================================================================
  // Input beats
  // ===========================================================================

  typedef struct {
    logic [BeatW-1:0] data;
    bit               sof;
    bit               eol;
    int               job;
    bit               pause;
  } beat_t;

  typedef enum int {
    ErrNone,
    ErrShort,
    ErrLong,
    ErrNoEol,
    ErrTruncate,
    ErrLineEdge,
    ErrJunkBefore,
    ErrJunkAfter,
    ErrExtraLines,
    ErrSofEol,
    ErrLongLast,
    ErrKinds
  } error_e;

  job_t        jobs       [$];
  beat_t       beats      [$];
  int unsigned frame_salt;

  function automatic logic [RgbW-1:0] mix(int unsigned value);
    value = value * 32'h9E3779B1 + frame_salt;
    value = value ^ (value >> 15);
    value = value * 32'h85EBCA77;
    return RgbW'(value ^ (value >> 13));
  endfunction

  // Blocks come out flat, two-colored or busy, depending on their region.
  function automatic logic [RgbW-1:0] pixel_at(int x, int y, int depth);
    int unsigned region;
    logic [RgbW-1:0] pixel;
    region = 32'(x / 8) * 4099 + 32'(y / 2) * 65537;
    case (mix(
        region
    ) % 4)
      0: pixel = mix(region + 1);
      1: pixel = chance(50) ? mix(region + 1) : mix(region + 2);
      default: pixel = RgbW'({$urandom(), $urandom()});
    endcase
    if (depth == 8 && chance(50)) begin
      // the upper two bits of each field must be ignored
      pixel = pixel ^ {2'(draw(0, 3)), 8'd0, 2'(draw(0, 3)), 8'd0, 2'(draw(0, 3)), 8'd0};
    end
    return pixel;
  endfunction

  function automatic beat_t make_beat(int job, int x, int y, int depth, bit sof, bit eol);
    beat_t b;
    for (int p = 0; p < PixelsPerBeat; p++) begin
      b.data[p*RgbW+:RgbW] = pixel_at(x + p, y, depth);
    end
    b.sof   = sof;
    b.eol   = eol;
    b.job   = job;
    b.pause = 1'b0;
    return b;
  endfunction

  task automatic add_junk(int count, int depth);
    for (int k = 0; k < count; k++) begin
      beats.push_back(make_beat(-1, 8 * k, 9999, depth, 1'b0, chance(20)));
    end
  endtask

  typedef enum int {
    PhaseRandom,
    PhaseFull,
    PhaseQuarter,
    PhaseSlow
  } phase_e;

  phase_e group_phases[$];

  // ends a group of frames run with one traffic pattern
  task automatic add_pause(phase_e phase = PhaseRandom);
    beat_t b;
    group_phases.push_back(phase);
    b       = make_beat(-1, 0, 0, 8, 1'b0, 1'b0);
    b.pause = 1'b1;
    beats.push_back(b);
  endtask

  // Queues one frame for a job with at most one deliberate framing error.
  task automatic add_frame(job_t job, error_e error);
    int job_index;
    int width;
    int height;
    int line_beats;
    int error_line;
    int depth;
    int lines;

    jobs.push_back(job);
    job_index  = jobs.size() - 1;
    width      = window_w(job.cfg);
    height     = window_h(job.cfg);
    line_beats = width / PixelsPerBeat;
    depth      = job.cfg.depth;
    error_line = draw(0, height - 1);
    frame_salt = $urandom();
    lines      = height;

    if (!job.cfg_ok || (job.cfg.partial && !job.partial_ok)) begin
      // refused frames get odd sizes too, as their input is dropped anyway
      width      = 8 * draw(1, 16);
      line_beats = width / PixelsPerBeat;
      lines      = draw(1, 4);
    end

    if (error == ErrJunkBefore) add_junk(draw(1, 6), depth);
    if (error == ErrExtraLines) lines = height + draw(1, 2);

    for (int y = 0; y < lines; y++) begin
      int count;
      bit drop_eol;
      count    = line_beats;
      drop_eol = 1'b0;
      if (y == error_line) begin
        case (error)
          ErrShort: count = draw(1, line_beats - 1);
          ErrLong:  count = line_beats + draw(1, 4);
          ErrNoEol: drop_eol = 1'b1;
          default:  ;
        endcase
      end
      if (error == ErrSofEol && y == 0) count = 1;
      if (error == ErrLongLast && y == height - 1) count = line_beats + draw(1, 3);
      for (int b = 0; b < count; b++) begin
        if (error == ErrTruncate && y == error_line && b == count / 2 && y + b > 0) begin
          return;
        end
        beats.push_back(
            make_beat(
            job_index, PixelsPerBeat * b, y, depth, y == 0 && b == 0, b == count - 1 && !drop_eol));
      end
      if (error == ErrLineEdge && y == error_line && y + 1 < lines) begin
        return;
      end
    end

    if (error == ErrJunkAfter) add_junk(draw(1, 6), depth);
  endtask

  // ===========================================================================
  // Reference of the ingest rules
  // ===========================================================================

  typedef enum int {
    ModelIdle,
    ModelRefused,
    ModelRun,
    ModelCut,
    ModelCutLast
  } model_state_e;

  typedef struct {
    sch_tag_t       tag;
    sch_blk_t       pix;
    logic           two;
    logic [QpW-1:0] qp;
  } block_t;

  model_state_e            model_state;
  frame_cfg_t              model_cfg;
  int                      model_w;
  int                      model_h;
  int                      model_x;
  int                      model_y;
  bit                      model_cut_reported;
  logic         [RgbW-1:0] pair_pixels        [2] [MaxFrameW];
  block_t                  expected           [$];
  block_t                  received           [$];
  int unsigned             blocks_checked;
  int unsigned             two_blocks;

  // event counts of the reference and of the DUT since the last checkpoint
  typedef enum int {
    EvDrop,
    EvShort,
    EvLong,
    EvEarly,
    EvCfgRefused,
    EvPartialRefused,
    EvKinds
  } event_e;

  int unsigned expected_events   [EvKinds];
  int unsigned seen_events       [EvKinds];
  int unsigned total_events      [EvKinds];
  int unsigned intervals_checked;
  int unsigned reset_intervals;

  function automatic sch_ycc_t to_ycc(logic [RgbW-1:0] rgb, int depth);
    int       mask;
    int       r;
    int       g;
    int       b;
    int       co;
    int       t;
    int       cg;
    sch_ycc_t px;
    mask  = (1 << depth) - 1;
    r     = int'(rgb[9:0]) & mask;
    g     = int'(rgb[19:10]) & mask;
    b     = int'(rgb[29:20]) & mask;
    co    = r - b;
    t     = b + (co >>> 1);
    cg    = g - t;
    px.y  = YW'(t + (cg >>> 1));
    px.co = CW'(co);
    px.cg = CW'(cg);
    return px;
  endfunction

  function automatic logic at_most_two(sch_blk_t pix);
    int distinct;
    sch_ycc_t seen[2];
    distinct = 0;
    for (int i = 0; i < BlockPixels; i++) begin
      bit known;
      known = 1'b0;
      for (int k = 0; k < distinct; k++) begin
        if (seen[k] == pix[i]) known = 1'b1;
      end
      if (!known) begin
        if (distinct == 2) return 1'b0;
        seen[distinct] = pix[i];
        distinct++;
      end
    end
    return 1'b1;
  endfunction

  // blocks of line pair `pair` of the window, in raster order
  task automatic emit_pair(int pair);
    frame_cfg_t c;
    int         spr;
    int         col_first;
    int         row_first;
    int         col_last;
    int         row_last;
    int         slice_rows;
    c          = model_cfg;
    spr        = spr_of(c);
    col_first  = c.partial ? c.col0 : 0;
    row_first  = c.partial ? c.row0 : 0;
    col_last   = c.partial ? c.col1 : spr - 1;
    row_last   = c.partial ? c.row1 : c.frame_h / c.slice_h - 1;
    slice_rows = c.slice_h / 2;
    for (int j = 0; j < model_w / 8; j++) begin
      block_t blk_ref;
      int     x;
      int     y;
      int     column;
      int     slice_row;
      int     width;
      int     blocks;
      x                        = col_first * c.slice_w + 8 * j;
      y                        = row_first * c.slice_h + 2 * pair;
      column                   = x / c.slice_w;
      slice_row                = y / c.slice_h;
      width                    = slice_width(c, column);
      blocks                   = width / 8;
      blk_ref.tag.slice        = SliceIdxW'(slice_row * spr + column);
      blk_ref.tag.slice_col    = SliceColW'(column);
      blk_ref.tag.slice_row    = SliceRowW'(slice_row);
      blk_ref.tag.col          = BlockColW'((x % c.slice_w) / 8);
      blk_ref.tag.slice_x0     = BlockColW'(column * c.slice_w / 8);
      blk_ref.tag.slice_blocks = BlockColW'(blocks);
      blk_ref.tag.row          = BlockRowW'((y % c.slice_h) / 2);
      blk_ref.tag.n            = BlockNumW'(int'(blk_ref.tag.row) * blocks + int'(blk_ref.tag.col));
      blk_ref.tag.nb           = BlockNumW'(blocks * slice_rows);
      blk_ref.tag.seg_first    = blk_ref.tag.col == 0;
      blk_ref.tag.seg_last     = int'(blk_ref.tag.col) == blocks - 1;
      blk_ref.tag.slice_last   = blk_ref.tag.seg_last && int'(blk_ref.tag.row) == slice_rows - 1;
      blk_ref.tag.row_last     = blk_ref.tag.slice_last && column == col_last;
      blk_ref.tag.frame_last   = blk_ref.tag.row_last && slice_row == row_last;
      for (int i = 0; i < BlockPixels; i++) begin
        blk_ref.pix[i] = to_ycc(pair_pixels[i/8][8*j+i%8], c.depth);
      end
      blk_ref.two = at_most_two(blk_ref.pix);
      blk_ref.qp  = QpW'(c.qp_init);
      if (blk_ref.two) two_blocks++;
      expected.push_back(blk_ref);
    end
  endtask

  task automatic line_done();
    if (model_y % 2 == 1) begin
      emit_pair(model_y / 2);
    end
    model_y++;
    model_x = 0;
  endtask

  task automatic model_data(beat_t b);
    for (int p = 0; p < PixelsPerBeat; p++) begin
      pair_pixels[model_y%2][model_x+p] = b.data[p*RgbW+:RgbW];
    end
    model_x += PixelsPerBeat;
    if (model_x == model_w) begin
      line_done();
      if (model_y == model_h) begin
        model_state        = b.eol ? ModelIdle : ModelCutLast;
        model_cut_reported = 1'b0;
      end else if (!b.eol) begin
        model_state        = ModelCut;
        model_cut_reported = 1'b0;
      end
    end else if (b.eol) begin
      expected_events[EvShort]++;
      for (int x = model_x; x < model_w; x++) begin
        pair_pixels[model_y%2][x] = b.data[BeatW-1-:RgbW];
      end
      line_done();
      if (model_y == model_h) model_state = ModelIdle;
    end
  endtask

  // an SOF met inside a frame completes it with black
  task automatic model_early_sof();
    expected_events[EvEarly]++;
    while (model_y < model_h) begin
      for (int x = model_x; x < model_w; x++) begin
        pair_pixels[model_y%2][x] = '0;
      end
      line_done();
    end
    model_state = ModelIdle;
  endtask

  task automatic model_beat(beat_t b);
    job_t job;
    case (model_state)
      ModelIdle, ModelRefused: begin
        if (!b.sof) begin
          if (model_state == ModelIdle) expected_events[EvDrop]++;
        end else begin
          job = jobs[b.job];
          if (!job.cfg_ok) begin
            expected_events[EvCfgRefused]++;
            model_state = ModelRefused;
          end else if (job.cfg.partial && !job.partial_ok) begin
            expected_events[EvPartialRefused]++;
            model_state = ModelRefused;
          end else begin
            model_cfg   = job.cfg;
            model_w     = window_w(job.cfg);
            model_h     = window_h(job.cfg);
            model_x     = 0;
            model_y     = 0;
            model_state = ModelRun;
            model_data(b);
          end
        end
      end
      ModelRun: begin
        if (b.sof) fail("SOF accepted inside a frame");
        model_data(b);
      end
      // the frame is complete and its long last line is cut up to its EOL;
      // an SOF ends the cut and starts the next frame
      ModelCutLast: begin
        if (b.sof) begin
          model_state = ModelIdle;
          model_beat(b);
        end else begin
          if (!model_cut_reported) begin
            expected_events[EvLong]++;
            model_cut_reported = 1'b1;
          end
          if (b.eol) model_state = ModelIdle;
        end
      end
      default: begin
        if (b.sof) fail("SOF accepted inside a cut line");
        if (!model_cut_reported) begin
          expected_events[EvLong]++;
          model_cut_reported = 1'b1;
        end
        if (b.eol) model_state = ModelRun;
      end
    endcase
  endtask

  task automatic compare_blocks();
    while (expected.size() != 0 && received.size() != 0) begin
      block_t exp_blk;
      block_t got;
      exp_blk = expected.pop_front();
      got     = received.pop_front();
      blocks_checked++;
      if (got.tag !== exp_blk.tag) begin
        fail($sformatf("block %0d tag %p, expected %p", blocks_checked, got.tag, exp_blk.tag));
      end
      if (got.pix !== exp_blk.pix) begin
        fail($sformatf(
             "block %0d (slice %0d n %0d) pixels %h, expected %h",
             blocks_checked,
             exp_blk.tag.slice,
             exp_blk.tag.n,
             got.pix,
             exp_blk.pix
             ));
      end
      if (got.two !== exp_blk.two || got.qp !== exp_blk.qp) begin
        fail($sformatf(
             "block %0d two %b qp %0d, expected %b %0d",
             blocks_checked,
             got.two,
             got.qp,
             exp_blk.two,
             exp_blk.qp
             ));
      end
    end
  endtask

  // At a reset the events of the last few beats may still be in the DUT's
  // pipeline and are lost, so up to ResetLostEvents of each kind may be missing.
  task automatic check_events(input string where, input bit at_reset);
    string names[EvKinds];
    names = '{"IN_DROP", "LINE_SHORT", "LINE_LONG", "SOF_EARLY", "CFG_REFUSED", "PARTIAL_REFUSED"};
    for (int e = 0; e < EvKinds; e++) begin
      if (at_reset ? (seen_events[e] > expected_events[e] ||
                      expected_events[e] > seen_events[e] + ResetLostEvents) :
                     seen_events[e] != expected_events[e]) begin
        fail($sformatf(
             "%s: %0d %s pulses, expected %0d", where, seen_events[e], names[e], expected_events[e]
             ));
      end
      total_events[e] += seen_events[e];
      seen_events[e]     = 0;
      expected_events[e] = 0;
    end
    if (at_reset) begin
      reset_intervals++;
    end else begin
      intervals_checked++;
    end
  endtask

  // ===========================================================================
  // Register side
  // ===========================================================================

  beat_t       presented;
  bit          presenting;
  bit          frame_busy;
  bit          allow_hold;
  int unsigned allow_hold_percent;
  int unsigned enc_off_left;
  int unsigned enc_off_odds;

  // Shadows copy on the take edge and show the new set from the next clock.
  always @(posedge clk) begin
    if (rst_n && ctl.sof_take) begin
      frame_cfg_t c;
      c = jobs[presented.job].cfg;
      cfg.fmt.frame_w <= DimW'(c.frame_w);
      cfg.fmt.frame_h <= DimW'(c.frame_h);
      cfg.fmt.slice_w <= DimW'(c.slice_w);
      cfg.fmt.slice_h <= DimW'(c.slice_h);
      cfg.fmt.depth10 <= c.depth == 10;
      cfg.fmt.bpp <= 4'(c.bpp);
      cfg.fmt.qp_init <= QpW'(c.qp_init);
      cfg.fmt.fm_base <= $urandom();
      cfg.fmt.spr <= SliceColW'(spr_of(c));
      cfg.fmt.last_w <= DimW'(last_w_of(c));
      cfg.win.partial <= c.partial;
      cfg.win.win_col0 <= SliceColW'(c.col0);
      cfg.win.win_col1 <= SliceColW'(c.col1);
      cfg.win.win_row0 <= SliceRowW'(c.row0);
      cfg.win.win_row1 <= SliceRowW'(c.row1);
    end
  end

  // ===========================================================================
  // Monitor
  // ===========================================================================

  int unsigned resets = 0;
  int unsigned resets_in_frame = 0;
  int unsigned first_offers = 0;
  int unsigned input_stalls = 0;
  int unsigned frame_stalls = 0;
  int unsigned blk_stalls = 0;
  int unsigned ring_full_cycles = 0;
  int unsigned frames_started = 0;
  int unsigned disabled_cycles = 0;
  bit          first_cycle;
  bit          count_frame_stalls;
  bit          was_reset;

  // Pulses registered before a reset edge still count.
  task automatic count_events();
    if (ctl.in_drop === 1'b1) seen_events[EvDrop]++;
    if (ctl.line_short === 1'b1) seen_events[EvShort]++;
    if (ctl.line_long === 1'b1) seen_events[EvLong]++;
    if (ctl.sof_early === 1'b1) seen_events[EvEarly]++;
    if (ctl.cfg_refused === 1'b1) seen_events[EvCfgRefused]++;
    if (ctl.partial_refused === 1'b1) seen_events[EvPartialRefused]++;
  endtask

  // Runs just after a rising edge on the values the edge sampled.
  task automatic sample ();
    logic accepted;

    count_events();
    if (!rst_n) begin
      if (s_axis.tready !== 1'b0) fail("s_axis_tready high in reset");
      if (!was_reset) begin
        resets++;
        if (model_state == ModelRun || model_state == ModelCut) resets_in_frame++;
        check_events("reset", 1'b1);
      end
      was_reset   = 1'b1;
      model_state = ModelIdle;
      frame_busy  = 1'b0;
      expected.delete();
      received.delete();
      return;
    end

    accepted = s_axis.tvalid && s_axis.tready;

    // port rules
    if (first_cycle && s_axis.tvalid && ctl.enc_en && (!presented.sof || ctl.sof_allow)) begin
      first_offers++;
      if (!accepted) fail("beat refused in the first cycle after reset");
    end
    if (s_axis.tvalid && s_axis.tuser[TuserSof] && !ctl.sof_allow && s_axis.tready) begin
      fail("SOF accepted without sof_allow");
    end
    if (ctl.sof_take !== (accepted && s_axis.tuser[TuserSof])) begin
      fail("sof_take does not match the SOF handshake");
    end
    if (!ctl.enc_en && (model_state == ModelIdle || model_state == ModelRefused)) begin
      disabled_cycles++;
      if (s_axis.tready !== 1'b0) fail("s_axis_tready high while disabled and idle");
    end
    if (s_axis.tvalid && !s_axis.tready) begin
      input_stalls++;
      if (count_frame_stalls && model_state == ModelRun && !presented.sof) begin
        frame_stalls++;
      end
    end

    if (ctl.cfg_refused || ctl.partial_refused) frame_busy = 1'b0;

    // input beats
    if (accepted) begin
      if (presented.sof) frames_started++;
      if (presented.sof) frame_busy = 1'b1;
      model_beat(presented);
    end else if (s_axis.tvalid && presented.sof &&
                 (model_state == ModelRun || model_state == ModelCut)) begin
      model_early_sof();
    end

    // blocks
    if (blk.valid && !blk.ready) blk_stalls++;
    if (u_dut.u_lbuf.write_slot && u_dut.u_lbuf.pending_valid && !u_dut.u_lbuf.space) begin
      ring_full_cycles++;
    end
    if (blk.valid && blk.ready) begin
      block_t got;
      got.tag = blk.tag;
      got.pix = blk.pix;
      got.two = blk.two;
      got.qp  = blk.qp;
      received.push_back(got);
      if (blk.tag.frame_last) frame_busy = 1'b0;
    end
    compare_blocks();
    was_reset = 1'b0;
  endtask

  // ===========================================================================
  // Driver
  // ===========================================================================

  int unsigned valid_percent;
  int unsigned ready_percent;
  bit          ready_every_fourth;
  int unsigned reset_left;
  bit          resets_enabled;
  bit          paused;

  task automatic new_phase(phase_e phase);
    if (phase != PhaseRandom) begin
      valid_percent      = 100;
      ready_percent      = (phase == PhaseSlow) ? 3 : 100;
      ready_every_fourth = phase == PhaseQuarter;
      allow_hold_percent = 0;
      return;
    end
    valid_percent      = chance(50) ? 100 : draw(20, 90);
    ready_every_fourth = 1'b0;
    case (draw(
        0, 4
    ))
      0:       ready_percent = 100;
      1:       ready_percent = 10;
      2: begin
        ready_percent      = 100;
        ready_every_fourth = 1'b1;
      end
      default: ready_percent = draw(30, 90);
    endcase
    allow_hold_percent = chance(50) ? 0 : draw(10, 80);
  endtask

  // Runs on the falling edge. A beat is held while valid waits for ready.
  task automatic drive(input logic taken);
    first_cycle = 1'b0;
    if (taken) begin
      void'(beats.pop_front());
      presenting = 1'b0;
    end

    if (reset_left != 0) begin
      reset_left--;
      rst_n = 1'b0;
      if (reset_left == 0) begin
        rst_n       = 1'b1;
        first_cycle = 1'b1;
      end
    end else if (resets_enabled && ($urandom() % ResetOdds == 0 ||
                                    (resets_in_frame == 0 && model_state == ModelRun &&
                                     model_y >= 2))) begin
      reset_left = draw(1, 3);
      rst_n      = 1'b0;
    end

    // next beat, with gaps
    paused = beats.size() != 0 && beats[0].pause;
    if (!presenting && beats.size() != 0 && !paused) begin
      presenting = first_cycle || chance(valid_percent);
      presented  = beats[0];
    end
    s_axis.tvalid = presenting;
    s_axis.tdata  = presenting ? presented.data : BeatW'({$urandom(), $urandom(), $urandom(),
                                                          $urandom()});
    s_axis.tuser = presenting ? {presented.eol, presented.sof} : TuserW'($urandom());

    // register side
    if (enc_off_left != 0) begin
      enc_off_left--;
    end else if (enc_off_odds != 0 && $urandom() % enc_off_odds == 0) begin
      enc_off_left = draw(5, 200);
    end
    ctl.enc_en    = enc_off_left == 0;
    allow_hold    = chance(allow_hold_percent);
    ctl.sof_allow = ctl.enc_en && !frame_busy && !allow_hold;
    if (presenting && presented.sof) begin
      ctl.cfg_ok     = jobs[presented.job].cfg_ok;
      ctl.partial_ok = jobs[presented.job].partial_ok;
    end else begin
      ctl.cfg_ok     = chance(50);
      ctl.partial_ok = chance(50);
    end

    blk.ready = ready_every_fourth ? (cycle % 4 == 0) : chance(ready_percent);
  endtask

  task automatic step();
    logic taken;
    @(posedge clk);
    taken = s_axis.tvalid && s_axis.tready;
    sample ();
    @(negedge clk);
    drive(taken);
  endtask

  // sends every queued beat up to the next pause, then waits for the blocks
  task automatic run_until_pause(input string where);
    int unsigned guard;
    while (beats.size() != 0 && !beats[0].pause) begin
      step();
    end
    guard = 0;
    while ((presenting || expected.size() != 0 || received.size() != 0 ||
            model_state == ModelRun || model_state == ModelCut || guard < 8) &&
           guard < DrainLimit) begin
      step();
      guard++;
    end
    if (guard >= DrainLimit) begin
      fail($sformatf(
           "%s: %0d blocks expected and %0d received unmatched, model state %s",
           where,
           expected.size(),
           received.size(),
           model_state.name()
           ));
    end
    check_events(where, 1'b0);
    if (beats.size() != 0) void'(beats.pop_front());
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  function automatic job_t ok_job(frame_cfg_t c);
    job_t job;
    job.cfg        = c;
    job.cfg_ok     = 1'b1;
    job.partial_ok = 1'b1;
    return job;
  endfunction

  task automatic basic();
    frame_cfg_t windowed;
    add_frame(ok_job(fixed_cfg(128, 8, 64, 8, 8, 8)), ErrNone);
    add_frame(ok_job(fixed_cfg(136, 8, 64, 8, 8, 8)), ErrNone);
    add_frame(ok_job(fixed_cfg(256, 8, 168, 2, 8, 6)), ErrNone);
    if (SCH_HAS_10BIT) add_frame(ok_job(fixed_cfg(200, 4, 96, 4, 10, 10)), ErrNone);
    add_frame(ok_job(fixed_cfg(1920, 4, 480, 4, 8, 8)), ErrNone);
    add_pause();
    windowed = fixed_cfg(336, 12, 96, 4, 8, 8);
    add_frame(ok_job(with_window(windowed, 1, 3, 1, 2)), ErrNone);
    add_frame(ok_job(with_window(windowed, 3, 3, 0, 0)), ErrNone);
    add_frame(ok_job(with_window(windowed, 0, 0, 2, 2)), ErrNone);
    add_frame(ok_job(with_window(windowed, 0, 3, 0, 2)), ErrNone);
    add_pause();
  endtask

  task automatic refusals();
    job_t job;
    job        = ok_job(fixed_cfg(128, 8, 64, 8, 8, 8));
    job.cfg_ok = 1'b0;
    add_frame(job, ErrNone);
    job            = ok_job(with_window(fixed_cfg(336, 12, 96, 4, 8, 8), 1, 2, 0, 1));
    job.partial_ok = 1'b0;
    add_frame(job, ErrNone);
    job            = ok_job(with_window(fixed_cfg(336, 12, 96, 4, 8, 8), 1, 2, 0, 1));
    job.cfg_ok     = 1'b0;
    job.partial_ok = 1'b0;
    add_frame(job, ErrNone);
    add_frame(ok_job(fixed_cfg(128, 8, 64, 8, 8, 8)), ErrNone);
    add_pause();
  endtask

  task automatic every_error();
    for (int e = ErrShort; e < ErrKinds; e++) begin
      frame_cfg_t c;
      c = random_cfg(1'b1, NarrowLimitW, 2);
      add_frame(ok_job(c), error_e'(e));
      add_frame(ok_job(c), ErrNone);
      add_pause();
    end
  endtask

  task automatic random_frames(int count, bit windows, bit errors_on, bit refusals_on);
    int error_turn;
    error_turn = draw(0, ErrKinds);
    for (int f = 0; f < count; f++) begin
      job_t   job;
      error_e error;
      job = ok_job(random_cfg(windows, chance(10) ? 1920 : NarrowLimitW, 3));
      if (refusals_on && chance(8)) job.cfg_ok = 1'b0;
      if (refusals_on && job.cfg.partial && chance(15)) job.partial_ok = 1'b0;
      error = ErrNone;
      if (errors_on && chance(75)) begin
        error = error_e'(ErrShort + error_turn % (ErrKinds - ErrShort));
        error_turn++;
      end
      add_frame(job, error);
      if (f % 3 == 2 || f == count - 1) begin
        add_frame(ok_job(random_cfg(windows, NarrowLimitW, 2)), ErrNone);
        add_pause();
      end
    end
  endtask

  task automatic throughput();
    frame_cfg_t c;
    for (int f = 0; f < 4; f++) begin
      c = fixed_cfg(1920, 48, 480, 16, 8, 8);
      if (SCH_HAS_10BIT && f % 2 == 1) c = fixed_cfg(1920, 48, 480, 16, 10, 10);
      add_frame(ok_job(c), ErrNone);
      add_frame(ok_job(c), ErrNone);
      add_pause(f < 2 ? PhaseFull : PhaseQuarter);
    end
  endtask

  // a slow consumer fills the ring and holds the input back
  task automatic slow_consumer();
    add_frame(ok_job(fixed_cfg(1920, 8, 480, 8, 8, 8)), ErrNone);
    add_pause(PhaseSlow);
  endtask

  int unsigned seed;

  task automatic run_all(input string name);
    int pause_index;
    pause_index = 0;
    while (beats.size() != 0) begin
      phase_e phase;
      phase = group_phases.pop_front();
      new_phase(phase);
      // a reset would drop the frame that is meant to fill the ring
      resets_enabled = SCENARIO == ScenarioRandom && phase != PhaseSlow;
      run_until_pause($sformatf("%s group %0d", name, pause_index));
      pause_index++;
    end
  endtask

  initial begin
    string name;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("START sch_ingest_tb: SCH_HAS_10BIT %0d SCENARIO %0d FRAMES %0d seed %0d",
             SCH_HAS_10BIT, SCENARIO, FRAMES, seed);

    rst_n              = 1'b0;
    s_axis.tvalid      = 1'b0;
    s_axis.tdata       = '0;
    s_axis.tuser       = '0;
    ctl.enc_en         = 1'b0;
    ctl.sof_allow      = 1'b0;
    ctl.cfg_ok         = 1'b0;
    ctl.partial_ok     = 1'b0;
    cfg.fmt            = '0;
    cfg.win            = '0;
    cfg.qpt            = '0;
    cfg.lambda         = '0;
    blk.ready          = 1'b0;
    presenting         = 1'b0;
    frame_busy         = 1'b0;
    enc_off_left       = 0;
    enc_off_odds       = 0;
    reset_left         = 3;
    resets_enabled     = 1'b0;
    model_state        = ModelIdle;
    was_reset          = 1'b1;
    count_frame_stalls = SCENARIO == ScenarioThroughput;
    new_phase(PhaseRandom);

    case (SCENARIO)
      ScenarioBasic: begin
        name = "basic";
        basic();
        refusals();
      end
      ScenarioErrors: begin
        name = "errors";
        every_error();
        every_error();
      end
      ScenarioWindows: begin
        name = "windows";
        random_frames(FRAMES, 1'b1, 1'b0, 1'b0);
      end
      ScenarioThroughput: begin
        name = "throughput";
        throughput();
      end
      default: begin
        name         = "random";
        enc_off_odds = 800;
        add_junk(3, 8);
        random_frames(FRAMES, 1'b1, 1'b1, 1'b1);
        slow_consumer();
      end
    endcase

    run_all(name);

    if (blocks_checked == 0 || frames_started == 0 || intervals_checked == 0) begin
      fail($sformatf(
           "nothing checked: %0d blocks, %0d frames, %0d intervals",
           blocks_checked,
           frames_started,
           intervals_checked
           ));
    end
    if (SCENARIO == ScenarioThroughput && frame_stalls != 0) begin
      fail($sformatf("gap-free input stalled %0d clocks inside frames", frame_stalls));
    end
    if (SCENARIO == ScenarioErrors || SCENARIO == ScenarioRandom) begin
      for (int e = EvDrop; e <= EvEarly; e++) begin
        if (total_events[e] == 0) fail($sformatf("no event of kind %0d was checked", e));
      end
    end
    if (SCENARIO == ScenarioBasic && (total_events[EvCfgRefused] == 0 ||
                                      total_events[EvPartialRefused] == 0)) begin
      fail("refusals not exercised");
    end
    if (SCENARIO == ScenarioRandom && (resets_in_frame == 0 || first_offers == 0 ||
                                       disabled_cycles == 0 || blk_stalls == 0 ||
                                       ring_full_cycles == 0)) begin
      fail($sformatf(
           "stimulus too weak: %0d resets in frame, %0d first, %0d disabled, %0d stalls, %0d full",
           resets_in_frame,
           first_offers,
           disabled_cycles,
           blk_stalls,
           ring_full_cycles
           ));
    end
    if (two_blocks == 0) fail("no block with two values");

    if (errors == 0) begin
      $display("PASS sch_ingest_tb: %0d frames, %0d blocks, %0d two-valued, %0d resets, %0d stalls",
               frames_started, blocks_checked, two_blocks, resets, input_stalls);
      $display("ring full %0d clocks, block output stalled %0d clocks", ring_full_cycles,
               blk_stalls);
      $display("events checked: %0d drop, %0d short, %0d long, %0d early, %0d/%0d refused",
               total_events[EvDrop], total_events[EvShort], total_events[EvLong],
               total_events[EvEarly], total_events[EvCfgRefused], total_events[EvPartialRefused]);
    end else begin
      $display("FAIL sch_ingest_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
