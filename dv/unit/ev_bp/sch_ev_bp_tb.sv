// =============================================================================
// sch_ev_bp_tb.sv : block-prediction evaluator testbench
// =============================================================================

module sch_ev_bp_tb
  import sch_pkg::*;
  import sch_pred_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter int BLOCKS        = 6000,
    parameter int MODEL_BLOCKS  = 3000
);

  localparam int PhaseBlocks = 250;
  localparam int ResetOdds = 1500;
  localparam int ErrorLimit = 10;
  localparam int CycleLimit = 80 * (BLOCKS + MODEL_BLOCKS) + 200000;
  localparam int ThroughputCycles = 400;
  localparam int BlockClocks = 4;
  localparam int FillClocks = 2 * BlockClocks;
  localparam int LatencyLimit = 12;
  localparam int WindowCols = 40;
  localparam int WindowLeft = 16;

  logic clk;
  logic rst_n;

  sch_nbr_if nbr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if cfg ();
  sch_cand_if cand (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sch_ev_bp #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .nbr  (nbr),
      .cfg  (cfg),
      .cand (cand)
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
      $display("FAIL sch_ev_bp_tb: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Block context
  // ===========================================================================

  // Samples as integers: [component][pixel] for the block and
  // [line][column][component] for the window, column 0 being x0 - 16.
  typedef struct {
    sch_tag_t       tag;
    logic [QpW-1:0] qp;
    int             depth;
    int             src[3][16];
    logic           above_valid;
    int             above[2][WindowCols][3];
    int             k[3][4];
  } context_t;

  typedef struct {
    sch_tag_t         tag;
    logic [QpW-1:0]   qp;
    logic             offered;
    logic [DistW-1:0] distortion;
    logic [CostW-1:0] cost;
    sch_code_t        code;
    sch_blk_t         recon;
    int               offset;
    int               sad_best;
    bit               tie_opposite;
    bit               edge_positive;
    bit               escape;
    int unsigned      taken_at;
    bit               from_model;
  } cand_t;

  // samples are in range, so only the low bits of each integer are kept
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sch_ycc_t make_ycc(int y, int co, int cg);
    sch_ycc_t px;
    px.y  = y[YW-1:0];
    px.co = co[CW-1:0];
    px.cg = cg[CW-1:0];
    return px;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int low_of(int comp, int depth);
    return (comp == 0) ? 0 : -((1 << depth) - 1);
  endfunction

  function automatic int high_of(int depth);
    return (1 << depth) - 1;
  endfunction

  function automatic int mid_of(int comp, int depth);
    return (comp == 0) ? 1 << (depth - 1) : 0;
  endfunction

  function automatic int abs_int(int v);
    return v < 0 ? -v : v;
  endfunction

  // ===========================================================================
  // Reference of the format rules
  // ===========================================================================

  function automatic int rice_length(int m, int k, int depth, inout bit escape);
    if ((m >> k) < QCap) return (m >> k) + 1 + k;
    escape = 1'b1;
    return QCap + depth + 4;
  endfunction

  function automatic cand_t expect_bp(context_t ctx);
    cand_t  c;
    int     x0;
    int     width;
    int     first;
    int     last;
    int     sad        [32];
    int     best;
    int     reference  [ 3] [16];
    int     recon      [ 3] [16];
    longint distortion;
    int     cost;
    int     shift;
    int     half;
    int     e;
    int     q;
    int     m;
    int     group_len;

    x0    = BlockW * int'(ctx.tag.col);
    width = BlockW * int'(ctx.tag.slice_blocks);
    first = (x0 >= 16) ? -16 : -x0;
    last  = (width - 8 - x0 < 15) ? width - 8 - x0 : 15;

    best  = 0;
    if (ctx.above_valid) begin
      for (int o = first; o <= last; o++) begin
        sad[o+16] = 0;
        for (int comp = 0; comp < 3; comp++) begin
          for (int i = 0; i < 16; i++) begin
            sad[o+16] += abs_int(ctx.src[comp][i] - ctx.above[i/8][WindowLeft+o+i%8][comp]);
          end
        end
      end
      for (int magnitude = 1; magnitude <= 16; magnitude++) begin
        for (int sign = -1; sign <= 1; sign += 2) begin
          int o;
          o = sign * magnitude;
          if (o >= first && o <= last && sad[o+16] < sad[best+16]) best = o;
        end
      end
      c.sad_best = sad[best+16];
      c.tie_opposite = -best >= first && -best <= last && best != 0 && sad[16-best] == sad[best+16];
      c.edge_positive = best > 0 && -best < first;
    end else begin
      c.sad_best      = 0;
      c.tie_opposite  = 1'b0;
      c.edge_positive = 1'b0;
    end

    for (int comp = 0; comp < 3; comp++) begin
      for (int i = 0; i < 16; i++) begin
        reference[comp][i] = ctx.above_valid ? ctx.above[i/8][WindowLeft+best+i%8][comp] :
            mid_of(comp, ctx.depth);
      end
    end

    c.tag          = ctx.tag;
    c.qp           = ctx.qp;
    c.offered      = ctx.above_valid;
    c.offset       = best;
    c.escape       = 1'b0;
    c.code         = '0;
    c.code.mode    = ModeBp;
    c.code.offset  = 5'(best + 16);
    c.code.hdr_len = HdrLenW'(7);
    distortion     = 0;
    cost           = 7;
    for (int comp = 0; comp < 3; comp++) begin
      shift = (comp == 0) ? int'(ctx.qp) / 2 : (int'(ctx.qp) + 1) / 2;
      half  = (shift > 0) ? 1 << (shift - 1) : 0;
      for (int i = 0; i < 16; i++) begin
        e = ctx.src[comp][i] - reference[comp][i];
        q = (abs_int(e) + half) >> shift;
        if (e < 0) q = -q;
        m = (q >= 0) ? 2 * q : -2 * q - 1;
        recon[comp][i] = reference[comp][i] + q * (1 << shift);
        if (recon[comp][i] < low_of(comp, ctx.depth)) recon[comp][i] = low_of(comp, ctx.depth);
        if (recon[comp][i] > high_of(ctx.depth)) recon[comp][i] = high_of(ctx.depth);
        e = ctx.src[comp][i] - recon[comp][i];
        distortion += longint'((comp == 0) ? 12 : (comp == 1 ? 2 : 3)) * e * e;
        c.code.comp[comp].val[i] = ValW'(m);
      end
      for (int g = 0; g < 4; g++) begin
        group_len = 0;
        for (int j = 0; j < 4; j++) begin
          group_len +=
              rice_length(int'(c.code.comp[comp].val[4*g+j]), ctx.k[comp][g], ctx.depth, c.escape);
        end
        c.code.comp[comp].k[g]   = KW'(ctx.k[comp][g]);
        c.code.comp[comp].len[g] = GroupLenW'(group_len);
        cost += group_len;
      end
    end
    for (int i = 0; i < 16; i++) begin
      c.recon[i] = make_ycc(recon[0][i], recon[1][i], recon[2][i]);
    end
    c.distortion = DistW'(distortion);
    c.cost       = CostW'(cost);
    return c;
  endfunction

  // ===========================================================================
  // Stimulus values
  // ===========================================================================

  int depth;

  function automatic int draw(int low, int high);
    return low + int'($urandom() % (high - low + 1));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  function automatic int clamp_comp(int v, int comp);
    if (v < low_of(comp, depth)) return low_of(comp, depth);
    if (v > high_of(depth)) return high_of(depth);
    return v;
  endfunction

  function automatic int random_sample(int comp);
    case ($urandom() % 4)
      0: return chance(50) ? low_of(comp, depth) : high_of(depth);
      default: return draw(low_of(comp, depth), high_of(depth));
    endcase
  endfunction

  // Pixels from the RGB cube, as the colour transform produces them
  function automatic void rgb_sample(output int y, output int co, output int cg);
    int r;
    int g;
    int b;
    int t;
    r  = draw(0, high_of(depth));
    g  = draw(0, high_of(depth));
    b  = draw(0, high_of(depth));
    co = r - b;
    t  = b + (co >>> 1);
    cg = g - t;
    y  = t + (cg >>> 1);
  endfunction

  function automatic int random_k();
    return chance(70) ? draw(0, 3) : draw(0, depth + 3);
  endfunction

  // Geometry of the slice around the block, with the edges favoured
  task automatic random_geometry(inout context_t ctx);
    int blocks;
    int col;
    case ($urandom() % 8)
      0: blocks = 1;
      1: blocks = 8;
      2: blocks = draw(2, 4);
      3: blocks = 60;
      default: blocks = draw(1, MaxBlockCols);
    endcase
    case ($urandom() % 6)
      0: col = 0;
      1: col = blocks - 1;
      2: col = (blocks > 1) ? 1 : 0;
      3: col = (blocks > 1) ? blocks - 2 : 0;
      default: col = draw(0, blocks - 1);
    endcase
    ctx.tag              = '0;
    ctx.tag.slice        = SliceIdxW'($urandom());
    ctx.tag.slice_col    = SliceColW'($urandom() % MaxSlicesPerRow);
    ctx.tag.slice_row    = SliceRowW'($urandom());
    ctx.tag.slice_blocks = BlockColW'(blocks);
    ctx.tag.col          = BlockColW'(col);
    ctx.tag.slice_x0     = BlockColW'($urandom());
    ctx.tag.row          = chance(12) ? '0 : BlockRowW'(draw(1, 1079));
    ctx.tag.n            = BlockNumW'($urandom());
    ctx.tag.nb           = BlockNumW'($urandom());
    ctx.tag.seg_first    = col == 0;
    ctx.tag.seg_last     = col == blocks - 1;
    ctx.tag.slice_last   = 1'($urandom());
    ctx.tag.row_last     = 1'($urandom());
    ctx.tag.frame_last   = 1'($urandom());
    ctx.above_valid      = ctx.tag.row != '0;
  endtask

  // Window and block contents of one kind. Kind 2 repeats the window with
  // period 2t, so offsets -t and +t see the same reference and tie.
  int unsigned kind_count[7];

  task automatic random_contents(inout context_t ctx, input int kind);
    int period;
    int shift_to;
    int noise;
    int base[3];
    period   = 2 * draw(1, 16);
    shift_to = draw(-16, 15);
    noise    = chance(50) ? 0 : draw(1, 8);
    for (int comp = 0; comp < 3; comp++) begin
      base[comp] = random_sample(comp);
    end
    for (int line = 0; line < 2; line++) begin
      for (int col = 0; col < WindowCols; col++) begin
        for (int comp = 0; comp < 3; comp++) begin
          case (kind)
            1: ctx.above[line][col][comp] = base[comp];
            2: begin
              if (col < period) ctx.above[line][col][comp] = random_sample(comp);
              else ctx.above[line][col][comp] = ctx.above[line][col-period][comp];
            end
            3: ctx.above[line][col][comp] = clamp_comp(base[comp] + (col - 20) * (comp + 1), comp);
            default: ctx.above[line][col][comp] = random_sample(comp);
          endcase
        end
      end
    end
    if (kind == 2) begin
      shift_to = -period / 2;
    end
    for (int i = 0; i < 16; i++) begin
      int y;
      int co;
      int cg;
      case (kind)
        0: begin
          rgb_sample(y, co, cg);
          ctx.src[0][i] = y;
          ctx.src[1][i] = co;
          ctx.src[2][i] = cg;
        end
        4: begin
          for (int comp = 0; comp < 3; comp++) begin
            ctx.src[comp][i] = random_sample(comp);
          end
        end
        default: begin
          for (int comp = 0; comp < 3; comp++) begin
            ctx.src[comp][i] = clamp_comp(
                ctx.above[i/8][WindowLeft+shift_to+i%8][comp] + draw(-noise, noise), comp);
          end
        end
      endcase
    end
    kind_count[kind]++;
  endtask

  task automatic random_context(output context_t ctx, input int qp_pick, input int kind);
    random_geometry(ctx);
    random_contents(ctx, kind);
    ctx.depth = depth;
    ctx.qp    = QpW'((qp_pick >= 0) ? qp_pick : draw(0, 2 * depth - 1));
    for (int comp = 0; comp < 3; comp++) begin
      for (int g = 0; g < 4; g++) begin
        ctx.k[comp][g] = random_k();
      end
    end
  endtask

  // ===========================================================================
  // Model-encoded frames
  // ===========================================================================

  import "DPI-C" function int ev_bp_model_frame(
    input int frame_w,
    input int frame_h,
    input int slice_w,
    input int slice_h,
    input int depth,
    input int bpp,
    input int qp_init,
    input int kind,
    input int seed
  );
  import "DPI-C" function int ev_bp_model_min_slice_h(
    input int slice_w,
    input int depth,
    input int bpp
  );
  import "DPI-C" function int ev_bp_model_field(
    input int block,
    input int field,
    input int a,
    input int b,
    input int c
  );

  typedef enum int {
    FieldSlice,
    FieldSliceRow,
    FieldSliceCol,
    FieldN,
    FieldNb,
    FieldBlockRow,
    FieldX0,
    FieldWidth,
    FieldQp,
    FieldKIn,
    FieldHasAbove,
    FieldAbove,
    FieldAboveInside,
    FieldSource,
    FieldBpOffered,
    FieldBpOffset,
    FieldBpLevel,
    FieldBpRecon,
    FieldBpHeader,
    FieldBpGroup,
    FieldBpBits,
    FieldBpDistLow,
    FieldBpDistHigh
  } field_e;

  context_t    model_contexts      [$];
  cand_t       model_expected      [$];
  int unsigned model_frames = 0;
  int unsigned model_offered = 0;
  int unsigned model_rows_zero = 0;
  int unsigned model_narrow = 0;
  int unsigned model_last_8 = 0;

  function automatic int field(int block, field_e which, int a = 0, int b = 0, int c = 0);
    return ev_bp_model_field(block, int'(which), a, b, c);
  endfunction

  // Context and block-prediction candidate of one block of the last frame
  task automatic model_block(input int index, input int slice_w, output context_t ctx,
                             output cand_t exp);
    int     blocks;
    int     col;
    longint distortion;
    blocks = field(index, FieldWidth) / BlockW;
    model_narrow += int'(blocks == 8);
    model_last_8 += int'(blocks == 1);
    col                  = field(index, FieldX0) / BlockW;

    ctx.tag              = '0;
    ctx.tag.slice        = SliceIdxW'(field(index, FieldSlice));
    ctx.tag.slice_col    = SliceColW'(field(index, FieldSliceCol));
    ctx.tag.slice_row    = SliceRowW'(field(index, FieldSliceRow));
    ctx.tag.col          = BlockColW'(col);
    ctx.tag.slice_x0     = BlockColW'(field(index, FieldSliceCol) * slice_w / BlockW);
    ctx.tag.slice_blocks = BlockColW'(blocks);
    ctx.tag.row          = BlockRowW'(field(index, FieldBlockRow));
    ctx.tag.n            = BlockNumW'(field(index, FieldN));
    ctx.tag.nb           = BlockNumW'(field(index, FieldNb));
    ctx.tag.seg_first    = col == 0;
    ctx.tag.seg_last     = col == blocks - 1;
    ctx.tag.slice_last   = field(index, FieldN) == field(index, FieldNb) - 1;
    ctx.depth            = depth;
    ctx.qp               = QpW'(field(index, FieldQp));
    ctx.above_valid      = field(index, FieldHasAbove) != 0;
    for (int comp = 0; comp < 3; comp++) begin
      for (int g = 0; g < 4; g++) begin
        ctx.k[comp][g] = field(index, FieldKIn, comp, g);
      end
      for (int i = 0; i < 16; i++) begin
        ctx.src[comp][i] = field(index, FieldSource, comp, i);
      end
      for (int line = 0; line < 2; line++) begin
        for (int column = 0; column < WindowCols; column++) begin
          ctx.above[line][column][comp] = (ctx.above_valid && field(index, FieldAboveInside, column)
                                           != 0) ? field(index, FieldAbove, line, comp, column) : 0;
        end
      end
    end

    exp              = '{default: 0};
    exp.tag          = ctx.tag;
    exp.qp           = ctx.qp;
    exp.offered      = field(index, FieldBpOffered) != 0;
    exp.from_model   = 1'b1;
    exp.offset       = field(index, FieldBpOffset);
    exp.code         = '0;
    exp.code.mode    = ModeBp;
    exp.code.offset  = 5'(exp.offset + 16);
    exp.code.hdr_len = HdrLenW'(field(index, FieldBpHeader));
    for (int comp = 0; comp < 3; comp++) begin
      for (int i = 0; i < 16; i++) begin
        exp.code.comp[comp].val[i] = ValW'(field(index, FieldBpLevel, comp, i));
      end
      for (int g = 0; g < 4; g++) begin
        exp.code.comp[comp].k[g]   = KW'(ctx.k[comp][g]);
        exp.code.comp[comp].len[g] = GroupLenW'(field(index, FieldBpGroup, comp, g));
      end
    end
    for (int i = 0; i < 16; i++) begin
      exp.recon[i] = sch_ycc_t'(field(index, FieldBpRecon, i));
    end
    distortion     = {32'(field(index, FieldBpDistHigh)), 32'(field(index, FieldBpDistLow))};
    exp.distortion = DistW'(distortion);
    exp.cost       = CostW'(field(index, FieldBpBits));
  endtask

  // Encodes a frame of random legal geometry and queues its blocks
  task automatic model_frame();
    int       slice_w;
    int       frame_w;
    int       slice_h;
    int       frame_h;
    int       bpp;
    int       blocks;
    context_t ctx;
    cand_t    exp;
    case ($urandom() % 4)
      0: slice_w = 64;
      1: slice_w = 8 * draw(9, 20);
      default: slice_w = 8 * draw(8, 32);
    endcase
    case ($urandom() % 4)
      0: frame_w = slice_w;
      1: frame_w = slice_w * draw(1, 3) + 8;
      default: frame_w = slice_w * draw(1, 3) + 8 * draw(0, slice_w / 8 - 1);
    endcase
    if (frame_w > 384) frame_w = slice_w;
    bpp = (depth == 10) ? 10 : (chance(50) ? 6 : 8);
    slice_h = ev_bp_model_min_slice_h(slice_w, depth, bpp) + 2 * draw(0, 2);
    frame_h = slice_h * draw(1, 2);
    blocks = ev_bp_model_frame(
        frame_w,
        frame_h,
        slice_w,
        slice_h,
        depth,
        bpp,
        draw(
            0, 2 * depth - 1
        ),
        int'(model_frames % 5),
        int'($urandom())
    );
    if (blocks <= 0) begin
      fail($sformatf(
           "model refused %0dx%0d with %0dx%0d slices at %0d bpp",
           frame_w,
           frame_h,
           slice_w,
           slice_h,
           bpp
           ));
      return;
    end
    model_frames++;
    for (int index = 0; index < blocks; index++) begin
      model_block(index, slice_w, ctx, exp);
      model_contexts.push_back(ctx);
      model_expected.push_back(exp);
    end
  endtask

  // ===========================================================================
  // Driving the port
  // ===========================================================================

  // Columns outside the slice and every column of block row 0 are driven
  // unknown, so a read of one shows up in the four-state run.
  task automatic put_context(context_t ctx);
    int x0;
    int width;
    x0              = BlockW * int'(ctx.tag.col);
    width           = BlockW * int'(ctx.tag.slice_blocks);
    nbr.tag         = ctx.tag;
    nbr.qp          = ctx.qp;
    nbr.two         = 1'($urandom());
    nbr.pred        = 3'($urandom());
    nbr.above_valid = ctx.above_valid;
    for (int comp = 0; comp < 3; comp++) begin
      for (int g = 0; g < 4; g++) begin
        nbr.k[comp][g] = KW'(ctx.k[comp][g]);
      end
    end
    for (int i = 0; i < 16; i++) begin
      nbr.pix[i] = make_ycc(ctx.src[0][i], ctx.src[1][i], ctx.src[2][i]);
    end
    for (int line = 0; line < 2; line++) begin
      for (int col = 0; col < WindowCols; col++) begin
        int x;
        x = x0 - WindowLeft + col;
        if (ctx.above_valid && x >= 0 && x < width) begin
          nbr.above[line][col] =
              make_ycc(ctx.above[line][col][0], ctx.above[line][col][1], ctx.above[line][col][2]);
        end else begin
          nbr.above[line][col] = 'x;
        end
      end
    end
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  cand_t       expected             [ $];
  cand_t       model_taken          [ $];
  context_t    pending              [ $];
  cand_t       pending_model        [ $];
  bit          model_mode = 1'b0;
  int          pending_kind;
  int unsigned errors = 0;
  int unsigned accepted = 0;
  int unsigned taken = 0;
  int unsigned stalls = 0;
  int unsigned input_waits = 0;
  int unsigned stalled_takes = 0;
  int unsigned resets = 0;
  int unsigned first_offers = 0;
  int unsigned offered_blocks = 0;
  int unsigned negative_ties = 0;
  int unsigned positive_ties = 0;
  int unsigned tie_magnitude        [17];
  int unsigned escapes = 0;
  int unsigned left_edge = 0;
  int unsigned right_edge = 0;
  int unsigned one_block_slices = 0;
  int unsigned offset_seen          [32];
  int unsigned qp_seen              [ 2] [20];
  int unsigned latency_max = 0;
  int unsigned latency_free_max = 0;
  logic        first_cycle;
  logic        free_flow;

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_ev_bp_tb: cycle %0d: %s", cycle, message);
    $error("%s", message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "too many errors");
    end
  endtask

  // The model forms no block-prediction candidate without a line pair above,
  // so only the flag is compared there.
  // The score is compared when it is taken, and the code and reconstruction
  // when the testbench, standing in for the decision, retires the candidate
  // from the evaluator's hold.
  cand_t held_exp  [$];
  cand_t held_model[$];
  bit    payload_only;

  task automatic compare(input cand_t exp);
    string source;
    source = exp.from_model ? "model" : "reference";
    if (!payload_only) begin
      if (cand.distortion !== exp.distortion && !(exp.from_model && !exp.offered)) begin
        fail($sformatf("%s: distortion %0d, expected %0d", source, cand.distortion, exp.distortion));
      end
      if (cand.cost !== exp.cost && !(exp.from_model && !exp.offered)) begin
        fail($sformatf("%s: cost %0d, expected %0d", source, cand.cost, exp.cost));
      end
    end
    if (!payload_only && (cand.tag !== exp.tag || cand.qp !== exp.qp || cand.offered !== exp.offered)) begin
      fail($sformatf(
           "%s: tag, qp or offered differ (offered %b, expected %b)",
           source,
           cand.offered,
           exp.offered
           ));
      return;
    end
    if (exp.from_model && !exp.offered || !payload_only) begin
      return;
    end
    if (cand.code.offset !== exp.code.offset) begin
      fail($sformatf("%s: offset %0d, expected %0d", source, int'(cand.code.offset) - 16, exp.offset
           ));
    end
    if (cand.code !== exp.code) begin
      fail($sformatf("%s: code %h, expected %h", source, cand.code, exp.code));
    end
    if (cand.recon !== exp.recon) begin
      fail($sformatf("%s: recon %h, expected %h", source, cand.recon, exp.recon));
    end
  endtask

  // Positive ties count the tie blocks whose negative twin lies outside the
  // slice.
  task automatic note_expected(cand_t exp, context_t ctx, bit tie_kind);
    int last_col;
    last_col = int'(ctx.tag.slice_blocks) - 1;
    if (exp.offered) begin
      offered_blocks++;
      offset_seen[exp.offset+16]++;
      if (exp.tie_opposite) begin
        negative_ties++;
        tie_magnitude[-exp.offset]++;
      end
      if (exp.edge_positive && tie_kind) positive_ties++;
      if (ctx.tag.col <= 1 && last_col > 1) left_edge++;
      if (int'(ctx.tag.col) >= last_col - 1 && last_col > 1) right_edge++;
      if (last_col == 0) one_block_slices++;
    end
    if (exp.escape) escapes++;
    qp_seen[ctx.depth==10][ctx.qp]++;
  endtask

  // Runs just after a rising edge on the values the edge sampled.
  // A taken block starts its search once the block before has had its four
  // clocks, so latency counts from that start.
  int unsigned last_start = 0;

  task automatic sample ();
    if (!rst_n) begin
      expected.delete();
      model_taken.delete();
      last_start = 0;
      held_exp.delete();
      held_model.delete();
      return;
    end

    if (first_cycle && nbr.valid) begin
      first_offers++;
      if (nbr.ready !== 1'b1) begin
        fail("block not taken in the first cycle after reset");
      end
    end

    if (nbr.valid && nbr.ready) begin
      cand_t exp;
      exp = expect_bp(pending[0]);
      exp.taken_at = last_start != 0 && last_start + BlockClocks > cycle ?
          last_start + BlockClocks : cycle;
      last_start = exp.taken_at;
      note_expected(exp, pending[0], pending_kind == 2);
      expected.push_back(exp);
      if (pending_model.size() != 0) begin
        exp = pending_model[0];
        model_taken.push_back(exp);
        model_offered += int'(exp.offered);
        model_rows_zero += int'(!exp.offered);
      end else begin
        exp.from_model = 1'b0;
        model_taken.push_back(exp);
      end
      pending.delete();
      pending_model.delete();
      accepted++;
    end

    if (cand.valid && !cand.ready) stalls++;
    if (nbr.valid && !nbr.ready) input_waits++;
    if (nbr.valid && nbr.ready && cand.valid && !cand.ready) stalled_takes++;
    if (cand.retire) begin
      if (held_exp.size() == 0) begin
        fail("retire without a candidate held");
      end else begin
        cand_t exp;
        cand_t model_exp;
        exp          = held_exp.pop_front();
        model_exp    = held_model.pop_front();
        payload_only = 1'b1;
        compare(exp);
        if (model_exp.from_model) compare(model_exp);
      end
    end
    if (cand.valid && cand.ready) begin
      if (expected.size() == 0) begin
        fail("candidate without a block");
      end else begin
        cand_t exp;
        cand_t model_exp;
        exp       = expected.pop_front();
        model_exp = model_taken.pop_front();
        payload_only = 1'b0;
        compare(exp);
        if (model_exp.from_model) compare(model_exp);
        held_exp.push_back(exp);
        held_model.push_back(model_exp);
        if (cycle - exp.taken_at > latency_max) latency_max = cycle - exp.taken_at;
        if (free_flow && cycle - exp.taken_at > latency_free_max) begin
          latency_free_max = cycle - exp.taken_at;
        end
      end
      taken++;
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned valid_percent;
  int unsigned ready_percent;
  int unsigned reset_left;
  logic        resets_enabled;
  int          qp_sweep;

  task automatic new_phase();
    case ($urandom() % 6)
      0: valid_percent = 30;
      1: valid_percent = 70;
      default: valid_percent = 100;
    endcase
    case ($urandom() % 5)
      0: ready_percent = 100;
      1: ready_percent = 50;
      2: ready_percent = 80;
      3: ready_percent = 20;
      default: ready_percent = 5;
    endcase
  endtask

  // The next context goes to the port and waits in pending until taken.
  task automatic new_block();
    context_t ctx;
    pending.delete();
    pending_model.delete();
    if (model_mode) begin
      if (model_contexts.size() == 0) model_frame();
      ctx          = model_contexts.pop_front();
      pending_kind = -1;
      pending_model.push_back(model_expected.pop_front());
    end else begin
      pending_kind = int'($urandom() % 5);
      random_context(ctx, qp_sweep, pending_kind);
      if (qp_sweep >= 0) qp_sweep = (qp_sweep + 1) % (2 * depth);
    end
    pending.push_back(ctx);
    put_context(ctx);
  endtask

  // Runs on the falling edge. A block is held while valid waits for ready.
  task automatic drive(input logic block_taken, input logic sending);
    first_cycle = 1'b0;
    if (reset_left != 0) begin
      reset_left--;
      rst_n     = 1'b0;
      nbr.valid = chance(50);
      if (reset_left == 0) begin
        rst_n       = 1'b1;
        nbr.valid   = 1'b1;
        first_cycle = 1'b1;
        new_block();
      end
    end else if (resets_enabled && $urandom() % ResetOdds == 0) begin
      reset_left = 1 + $urandom() % 3;
      rst_n      = 1'b0;
      resets++;
    end else if (!nbr.valid || block_taken) begin
      nbr.valid = sending && chance(valid_percent);
      if (nbr.valid) begin
        new_block();
      end
    end
    cand.ready  = chance(ready_percent);
    cand.retire = held_exp.size() != 0 && chance(ready_percent);
  endtask

  task automatic set_depth(input int new_depth);
    depth           = new_depth;
    cfg.fmt         = '0;
    cfg.fmt.depth10 = new_depth == 10;
    cfg.fmt.bpp     = (new_depth == 10) ? 4'd10 : 4'd8;
    cfg.fmt.frame_w = 12'd1920;
    cfg.fmt.slice_w = 12'd480;
    cfg.win         = '0;
    cfg.qpt         = '0;
    cfg.lambda      = '0;
  endtask

  // one clock of traffic
  task automatic step(input logic sending);
    logic block_taken;
    @(posedge clk);
    block_taken = nbr.valid && nbr.ready;
    sample ();
    @(negedge clk);
    drive(block_taken, sending);
  endtask

  // stops the input and waits until every block has left
  task automatic drain();
    int unsigned guard;
    guard = 0;
    while ((nbr.valid || expected.size() != 0 || held_exp.size() != 0) && guard < 4000) begin
      step(1'b0);
      guard++;
    end
    if (expected.size() != 0) begin
      fail($sformatf("%0d candidates missing", expected.size()));
      expected.delete();
    end
  endtask

  // Input always valid and output always ready. The evaluator holds two
  // blocks, so after an idle spell the third block waits until the first has
  // left its slot, eight clocks after the first was taken. From then on every
  // block must follow the one before within four clocks, and its candidate
  // must come within the latency.
  task automatic throughput();
    int unsigned taken_before;
    int unsigned last_count;
    int unsigned last_cycle;
    int unsigned first_cycle;
    int unsigned fill_clocks;
    int unsigned largest_gap;
    ready_percent  = 100;
    valid_percent  = 100;
    resets_enabled = 1'b0;
    free_flow      = 1'b1;
    taken_before   = accepted;
    last_count     = accepted;
    last_cycle     = 0;
    first_cycle    = 0;
    fill_clocks    = 0;
    largest_gap    = 0;
    for (int c = 0; c < ThroughputCycles; c++) begin
      step(1'b1);
      if (accepted != last_count) begin
        case (accepted - taken_before)
          1: first_cycle = cycle;
          2, 3: fill_clocks = cycle - first_cycle;
          default: if (cycle - last_cycle > largest_gap) largest_gap = cycle - last_cycle;
        endcase
        last_cycle = cycle;
        last_count = accepted;
      end
    end
    if (fill_clocks > FillClocks || largest_gap > BlockClocks ||
        accepted - taken_before < ThroughputCycles / BlockClocks - 1) begin
      fail($sformatf(
           "%0d blocks in %0d clocks, third block %0d clocks after the first, largest gap %0d clocks after it",
           accepted - taken_before,
           ThroughputCycles,
           fill_clocks,
           largest_gap
           ));
    end else begin
      $display(
          "throughput: %0d blocks in %0d clocks, third block %0d clocks after the first, largest gap %0d clocks after it",
          accepted - taken_before, ThroughputCycles, fill_clocks, largest_gap);
    end
    drain();
    free_flow      = 1'b0;
    resets_enabled = 1'b1;
  endtask

  int unsigned seed;
  int unsigned random_start;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("START sch_ev_bp_tb: SCH_HAS_10BIT %0d BLOCKS %0d seed %0d", SCH_HAS_10BIT, BLOCKS,
             seed);

    rst_n           = 1'b0;
    nbr.valid       = 1'b0;
    nbr.tag         = '0;
    nbr.pix         = '0;
    nbr.two         = 1'b0;
    nbr.qp          = '0;
    nbr.above_valid = 1'b0;
    nbr.above       = '0;
    nbr.pred        = '0;
    nbr.k           = '0;
    cand.ready      = 1'b0;
    cand.retire     = 1'b0;
    reset_left      = 3;
    resets_enabled  = 1'b1;
    free_flow       = 1'b0;
    qp_sweep        = -1;
    set_depth(8);
    new_phase();

    // rate and latency at each depth
    for (int d = 0; d < (SCH_HAS_10BIT ? 2 : 1); d++) begin
      set_depth(d == 0 ? 8 : 10);
      throughput();
    end

    // every QP at each depth, then random traffic
    for (int d = 0; d < (SCH_HAS_10BIT ? 2 : 1); d++) begin
      set_depth(d == 0 ? 8 : 10);
      qp_sweep = 0;
      new_phase();
      for (int b = accepted; accepted < b + 8 * 2 * depth;) begin
        step(1'b1);
      end
      drain();
      qp_sweep = -1;
    end

    // model-encoded frames at each depth
    model_mode = 1'b1;
    for (int d = 0; d < (SCH_HAS_10BIT ? 2 : 1); d++) begin
      set_depth(d == 0 ? 8 : 10);
      model_contexts.delete();
      model_expected.delete();
      for (int b = accepted; accepted < b + MODEL_BLOCKS / (SCH_HAS_10BIT ? 2 : 1);) begin
        if (model_contexts.size() == 0 && !nbr.valid) new_phase();
        step(1'b1);
      end
      drain();
    end
    model_mode   = 1'b0;

    random_start = accepted;
    while (accepted < random_start + BLOCKS) begin
      set_depth((SCH_HAS_10BIT && chance(50)) ? 10 : 8);
      new_phase();
      for (int b = accepted; accepted < b + PhaseBlocks && accepted < random_start + BLOCKS;) begin
        step(1'b1);
      end
      drain();
    end

    for (int k = 0; k < 5; k++) begin
      if (kind_count[k] == 0) fail($sformatf("no block of kind %0d", k));
    end
    for (int o = 0; o < 32; o++) begin
      if (offset_seen[o] == 0) fail($sformatf("offset %0d never chosen", o - 16));
    end
    for (int d = 0; d < (SCH_HAS_10BIT ? 2 : 1); d++) begin
      for (int qp = 0; qp < (d == 0 ? 16 : 20); qp++) begin
        if (qp_seen[d][qp] == 0) fail($sformatf("QP %0d at depth %0d never seen", qp, 8 + 2 * d));
      end
    end
    if (stalls == 0 || input_waits == 0 || stalled_takes == 0 || resets == 0 ||
        first_offers == 0 || negative_ties == 0 ||
        positive_ties == 0 || escapes == 0 || left_edge == 0 || right_edge == 0 ||
        one_block_slices == 0) begin
      fail($sformatf(
           "stimulus too weak: %0d stalls, %0d input waits, %0d takes in a stall, %0d resets, %0d first, %0d/%0d ties, %0d escapes, %0d/%0d edges, %0d one-block",
           stalls,
           input_waits,
           stalled_takes,
           resets,
           first_offers,
           negative_ties,
           positive_ties,
           escapes,
           left_edge,
           right_edge,
           one_block_slices
           ));
    end
    for (int magnitude = 1; magnitude < 16; magnitude++) begin
      if (tie_magnitude[magnitude] == 0)
        fail($sformatf("no tie at offsets -%0d and +%0d", magnitude, magnitude));
    end
    if (MODEL_BLOCKS > 0 && (model_offered == 0 || model_rows_zero == 0 || model_narrow == 0 ||
                             model_last_8 == 0)) begin
      fail($sformatf(
           "model blocks too few: %0d offered, %0d in row 0, %0d in 64-pixel and %0d in 8-pixel slices",
           model_offered,
           model_rows_zero,
           model_narrow,
           model_last_8
           ));
    end
    if (latency_free_max > LatencyLimit) begin
      fail($sformatf("candidate %0d clocks after its block", latency_free_max));
    end
    if (errors == 0) begin
      $display(
          "PASS sch_ev_bp_tb: %0d blocks, %0d offered, %0d model blocks from %0d frames (%0d offered), %0d/%0d ties, %0d escapes, %0d resets, %0d takes in a stall, latency %0d clocks free-flowing, %0d at most",
          accepted, offered_blocks, model_offered + model_rows_zero, model_frames, model_offered,
          negative_ties, positive_ties, escapes, resets, stalled_takes, latency_free_max,
          latency_max);
    end else begin
      $display("FAIL sch_ev_bp_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
