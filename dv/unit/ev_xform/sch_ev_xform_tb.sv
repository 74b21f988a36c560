// =============================================================================
// sch_ev_xform_tb.sv : transform evaluator testbench with format reference
// =============================================================================

module sch_ev_xform_tb
  import sch_pkg::*;
  import sch_pred_pkg::*;
  import sch_xform_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter int BLOCKS        = 6000,
    parameter bit MODEL         = 1'b0,
    parameter int RATE_FRAMES   = 3
);

  localparam int PhaseBlocks = 250;
  localparam int ResetOdds = 2000;
  localparam int ErrorLimit = 10;
  localparam int CycleLimit = 40 * BLOCKS + 20000;
  localparam int ThroughputCycles = 400;
  localparam int BlockClocks = 4;
  localparam int LatencyLimit = 12;
  localparam int Kinds = 7;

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

  sch_ev_xform #(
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
      $display("FAIL sch_ev_xform_tb: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Reference of the format rules
  // ===========================================================================

  typedef struct {
    sch_tag_t         tag;
    logic [QpW-1:0]   qp;
    logic [DistW-1:0] distortion;
    logic [CostW-1:0] cost;
    sch_code_t        code;
    sch_blk_t         recon;
    int unsigned      taken_cycle;
    bit               escape;
    bit               below;
    bit               clamped;
  } cand_t;

  typedef sch_ycc_t [1:0][NbrWinCols-1:0] window_t;

  int unsigned escapes = 0;
  int unsigned below_escape = 0;
  int unsigned clamps = 0;

  function automatic int sample_of(sch_ycc_t px, int comp);
    case (comp)
      0: return int'(px.y);
      1: return int'(px.co);
      default: return int'(px.cg);
    endcase
  endfunction

  // samples are in range, so only the low bits of each integer are kept
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sch_ycc_t make_ycc(int y, int co, int cg);
    sch_ycc_t px;
    px.y  = y[YW-1:0];
    px.co = co[CW-1:0];
    px.cg = cg[CW-1:0];
    return px;
  endfunction

  function automatic sch_ycc_t with_comp(sch_ycc_t px, int comp, int value);
    sch_ycc_t out;
    out = px;
    case (comp)
      0: out.y = value[YW-1:0];
      1: out.co = value[CW-1:0];
      default: out.cg = value[CW-1:0];
    endcase
    return out;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int rice_length(int m, int k, int depth);
    if ((m >> k) < QCap) return (m >> k) + 1 + k;
    return QCap + depth + 4;
  endfunction

  function automatic cand_t expect_xform(sch_blk_t pix, window_t above, logic above_valid, int qp,
                                         sch_kctx_t k, int depth, sch_tag_t tag);
    cand_t  c;
    longint distortion;
    int     cost;
    c.tag          = tag;
    c.qp           = QpW'(qp);
    c.code         = '0;
    c.code.mode    = ModeXform;
    c.code.hdr_len = HdrLenW'(2);
    c.escape       = 1'b0;
    c.below        = 1'b0;
    c.clamped      = 1'b0;
    c.recon        = '0;
    distortion     = 0;
    cost           = 2;
    for (int comp = 0; comp < 3; comp++) begin
      int s;
      int top;
      int low;
      int weight;
      int m[16];
      s = (comp == 0) ? qp / 2 : (qp + 1) / 2;
      top = (1 << depth) - 1;
      low = (comp == 0) ? 0 : -top;
      weight = (comp == 0) ? 12 : ((comp == 1) ? 2 : 3);
      for (int h = 0; h < 2; h++) begin
        int     pred;
        longint t    [2][4];
        longint level[4][2];
        pred = (comp == 0) ? 1 << (depth - 1) : 0;
        if (above_valid) begin
          int sum;
          sum = 0;
          for (int j = 0; j < 4; j++) begin
            sum += sample_of(above[1][NbrWinLeft+4*h+j], comp);
          end
          pred = (sum + 2) >>> 2;
        end
        for (int line = 0; line < 2; line++) begin
          longint r[4];
          for (int j = 0; j < 4; j++) begin
            r[j] = longint'(sample_of(pix[8*line+4*h+j], comp) - pred);
          end
          t[line][0] = r[0] + r[1] + r[2] + r[3];
          t[line][1] = 2 * r[0] + r[1] - r[2] - 2 * r[3];
          t[line][2] = r[0] - r[1] - r[2] + r[3];
          t[line][3] = r[0] - 2 * r[1] + 2 * r[2] - r[3];
        end
        for (int freq = 0; freq < 4; freq++) begin
          longint mf;
          longint coef[2];
          mf = (freq % 2 == 1) ? 14654 : 23170;
          coef[0] = t[0][freq] + t[1][freq];
          coef[1] = t[0][freq] - t[1][freq];
          for (int d = 0; d < 2; d++) begin
            longint magnitude;
            magnitude = ((coef[d] < 0 ? -coef[d] : coef[d]) * mf + (longint'(21845) << s)) >>
                (16 + s);
            level[freq][d] = coef[d] < 0 ? -magnitude : magnitude;
            m[4*freq+2*d+h] = int'(level[freq][d] >= 0 ? 2 * level[freq][d] :
                                                         -2 * level[freq][d] - 1);
          end
        end
        for (int line = 0; line < 2; line++) begin
          longint a[4];
          longint x[4];
          for (int freq = 0; freq < 4; freq++) begin
            longint mf;
            longint v  [2];
            mf = (freq % 2 == 1) ? 14654 : 23170;
            v[0] = level[freq][0] * mf * (longint'(1) << s);
            v[1] = level[freq][1] * mf * (longint'(1) << s);
            a[freq] = (line == 0) ? v[0] + v[1] : v[0] - v[1];
          end
          x[0] = a[0] + 2 * a[1] + a[2] + a[3];
          x[1] = a[0] + a[1] - a[2] - 2 * a[3];
          x[2] = a[0] - a[1] - a[2] + 2 * a[3];
          x[3] = a[0] - 2 * a[1] + a[2] - a[3];
          for (int j = 0; j < 4; j++) begin
            longint value;
            int     error;
            int     i;
            i = 8 * line + 4 * h + j;
            value = longint'(pred) + ((x[j] + 32768) >>> 16);
            if (value < low) begin
              value = low;
              c.clamped = 1'b1;
            end
            if (value > top) begin
              value = top;
              c.clamped = 1'b1;
            end
            c.recon[i] = with_comp(c.recon[i], comp, int'(value));
            error = sample_of(pix[i], comp) - int'(value);
            distortion += longint'(weight) * error * error;
          end
        end
      end
      for (int g = 0; g < 4; g++) begin
        int length;
        length = 0;
        for (int j = 0; j < 4; j++) begin
          length += rice_length(m[4*g+j], int'(k[comp][g]), depth);
          if ((m[4*g+j] >> int'(k[comp][g])) >= QCap) c.escape = 1'b1;
          if ((m[4*g+j] >> int'(k[comp][g])) == QCap - 1) c.below = 1'b1;
        end
        c.code.comp[comp].len[g] = GroupLenW'(length);
        c.code.comp[comp].k[g]   = k[comp][g];
        cost += length;
      end
      for (int i = 0; i < 16; i++) begin
        c.code.comp[comp].val[i] = ValW'(m[i]);
      end
    end
    c.distortion = DistW'(distortion);
    c.cost       = CostW'(cost);
    return c;
  endfunction

  // ===========================================================================
  // Model-encoded blocks
  // ===========================================================================

  import "DPI-C" function int xf_model_encode(
    input int depth,
    input int bpp,
    input int frame_w,
    input int frame_h,
    input int slice_w,
    input int slice_h,
    input int qp,
    input int pattern,
    input int seed
  );

  import "DPI-C" function void xf_model_block(
    input int index,
    output int has_above,
    output int qp,
    output int source[48],
    output int above[240],
    output int in_slice[40],
    output int k[12],
    output int offered,
    output int levels[48],
    output int group_bits[12],
    output int bits,
    output longint distortion_value,
    output int recon[48]
  );

  int unsigned model_count = 0;
  int unsigned model_index = 0;
  int unsigned model_blocks = 0;
  int unsigned model_frames = 0;
  cand_t       model_held;

  // Reconstruction of the model's levels by the package's inverse functions,
  // as the decoder forms it
  function automatic sch_blk_t package_recon(sch_code_t code, window_t above, logic above_valid,
                                             int qp, int depth);
    sch_blk_t recon;
    recon = '0;
    for (int comp = 0; comp < 3; comp++) begin
      logic [ShiftW-1:0] s;
      s = shift_of(comp, QpW'(qp));
      for (int h = 0; h < 2; h++) begin
        sch_smp_t [3:0] upper;
        sch_smp_t       pred;
        xf_dq_t         dq    [4][2];
        for (int j = 0; j < 4; j++) begin
          upper[j] = get_comp(above[1][NbrWinLeft+4*h+j], comp);
        end
        pred = xf_half_pred(upper, above_valid, comp, depth == 10);
        for (int freq = 0; freq < 4; freq++) begin
          for (int d = 0; d < 2; d++) begin
            dq[freq][d] =
                xf_dequant_mul(unmap_signed(code.comp[comp].val[xf_index(freq, d, h)]), freq, s);
          end
        end
        for (int line = 0; line < 2; line++) begin
          xf_ihaar4_t lifted;
          xf_icore4_t rows;
          for (int freq = 0; freq < 4; freq++) begin
            lifted[freq] = xf_haar_inv(dq[freq][0], dq[freq][1], 1'(line));
          end
          rows = xf_core_inv(lifted);
          for (int j = 0; j < 4; j++) begin
            recon[8*line+4*h+j] =
                set_comp(recon[8*line+4*h+j], comp, xf_recon(rows[j], pred, comp, depth == 10));
          end
        end
      end
    end
    return recon;
  endfunction

  // Fetches the next traced block onto the port, with random samples in the
  // window columns outside the slice. Returns 0 once the frame is done.
  function automatic bit model_block();
    int     has_above;
    int     qp;
    int     source           [ 48];
    int     above            [240];
    int     in_slice         [ 40];
    int     k                [ 12];
    int     offered;
    int     levels           [ 48];
    int     group_bits       [ 12];
    int     bits;
    longint distortion_value;
    int     recon            [ 48];
    if (model_index >= model_count) return 1'b0;
    xf_model_block(model_index, has_above, qp, source, above, in_slice, k, offered, levels,
                   group_bits, bits, distortion_value, recon);
    model_index++;
    nbr.above_valid = has_above != 0;
    nbr.qp          = QpW'(qp);
    nbr.tag         = random_tag();
    nbr.two         = 1'($urandom());
    nbr.pred        = 3'($urandom());
    for (int i = 0; i < BlockPixels; i++) begin
      nbr.pix[i] = make_ycc(source[i], source[16+i], source[32+i]);
    end
    for (int line = 0; line < 2; line++) begin
      for (int col = 0; col < NbrWinCols; col++) begin
        nbr.above[line][col] = (in_slice[col] != 0) ? make_ycc(
            above[(3*line)*NbrWinCols+col],
            above[(3*line+1)*NbrWinCols+col],
            above[(3*line+2)*NbrWinCols+col]
        ) : random_range();
      end
    end
    model_held.tag          = nbr.tag;
    model_held.qp           = nbr.qp;
    model_held.code         = '0;
    model_held.code.mode    = ModeXform;
    model_held.code.hdr_len = HdrLenW'(2);
    model_held.cost         = CostW'(bits);
    model_held.distortion   = DistW'(distortion_value);
    model_held.escape       = 1'b0;
    model_held.below        = 1'b0;
    model_held.clamped      = 1'b0;
    model_held.recon        = '0;
    if (offered == 0) model_held.cost = '1;
    for (int comp = 0; comp < 3; comp++) begin
      for (int g = 0; g < 4; g++) begin
        nbr.k[comp][g]                    = KW'(k[4*comp+g]);
        model_held.code.comp[comp].k[g]   = KW'(k[4*comp+g]);
        model_held.code.comp[comp].len[g] = GroupLenW'(group_bits[4*comp+g]);
      end
      for (int i = 0; i < BlockPixels; i++) begin
        model_held.code.comp[comp].val[i] = ValW'(levels[16*comp+i]);
        model_held.recon[i] = with_comp(model_held.recon[i], comp, recon[16*comp+i]);
      end
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Stimulus values
  // ===========================================================================

  int depth;
  int depths[2];
  int depth_count;

  function automatic int draw(int low, int high);
    return low + int'($urandom() % (high - low + 1));
  endfunction

  function automatic sch_ycc_t rgb_pixel(int r, int g, int b);
    int co;
    int t;
    int cg;
    co = r - b;
    t  = b + (co >>> 1);
    cg = g - t;
    return make_ycc(t + (cg >>> 1), co, cg);
  endfunction

  function automatic sch_ycc_t random_rgb();
    int top;
    top = (1 << depth) - 1;
    return rgb_pixel(draw(0, top), draw(0, top), draw(0, top));
  endfunction

  function automatic sch_ycc_t random_range();
    int top;
    top = (1 << depth) - 1;
    return make_ycc(draw(0, top), draw(-top, top), draw(-top, top));
  endfunction

  function automatic sch_ycc_t extreme();
    int top;
    int values[5];
    top = (1 << depth) - 1;
    values = '{-top, -top + 1, 0, top - 1, top};
    return make_ycc(($urandom() % 2 == 1) ? top : 0, values[$urandom()%5], values[$urandom()%5]);
  endfunction

  // one end of every range, or the other
  function automatic sch_ycc_t corner(bit high);
    int top;
    top = (1 << depth) - 1;
    return high ? make_ycc(top, top, top) : make_ycc(0, -top, -top);
  endfunction

  function automatic sch_ycc_t near(sch_ycc_t base, int spread);
    int top;
    int value[3];
    top = (1 << depth) - 1;
    for (int comp = 0; comp < 3; comp++) begin
      value[comp] = sample_of(base, comp) + draw(-spread, spread);
      if (value[comp] > top) value[comp] = top;
      if (value[comp] < ((comp == 0) ? 0 : -top)) value[comp] = (comp == 0) ? 0 : -top;
    end
    return make_ycc(value[0], value[1], value[2]);
  endfunction

  int unsigned kind_count[Kinds];

  // The line pair above is filled whole, so a misplaced window column shows.
  function automatic void random_context(output sch_blk_t pix, output window_t above);
    int       kind;
    bit       high;
    sch_ycc_t base;
    kind = $urandom() % Kinds;
    kind_count[kind]++;
    high = $urandom() % 2 == 1;
    base = random_rgb();
    for (int line = 0; line < 2; line++) begin
      for (int x = 0; x < NbrWinCols; x++) begin
        case (kind)
          0, 1:    above[line][x] = random_rgb();
          2:       above[line][x] = extreme();
          3, 4:    above[line][x] = near(base, 3);
          5:       above[line][x] = corner(!high);
          default: above[line][x] = random_range();
        endcase
      end
    end
    for (int i = 0; i < BlockPixels; i++) begin
      case (kind)
        0:       pix[i] = random_rgb();
        1:       pix[i] = random_range();
        2:       pix[i] = extreme();
        3:       pix[i] = near(base, 12);
        4:       pix[i] = base;
        5:       pix[i] = corner(high);
        default: pix[i] = ($urandom() % 2 == 1) ? corner(1'b1) : corner(1'b0);
      endcase
    end
  endfunction

  function automatic sch_tag_t random_tag();
    logic [$bits(sch_tag_t)-1:0] bits;
    for (int w = 0; w < $bits(sch_tag_t); w += 32) begin
      bits[w+:32] = $urandom();
    end
    return bits;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  cand_t       expected            [$];
  int unsigned errors = 0;
  int unsigned accepted = 0;
  int unsigned given = 0;
  int unsigned dropped = 0;
  int unsigned stalls = 0;
  int unsigned resets = 0;
  int unsigned first_offers = 0;
  int unsigned row0_blocks = 0;
  int unsigned later_blocks = 0;
  int unsigned largest_latency = 0;
  bit          measure_latency;
  bit          qp_seen             [2] [20];
  logic        first_cycle;
  logic        was_valid;

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_ev_xform_tb: cycle %0d: %s", cycle, message);
    $error("%s", message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "too many errors");
    end
  endtask

  // The score is compared when it is taken, and the code and reconstruction
  // when the testbench, standing in for the decision, retires the candidate
  // from the evaluator's hold.
  cand_t held_exp[$];
  bit    payload_only;

  task automatic compare(input cand_t exp);
    if (!payload_only && (cand.tag !== exp.tag || cand.qp !== exp.qp || cand.offered !== 1'b1)) begin
      fail($sformatf("tag, qp or offered differ (offered %b)", cand.offered));
      return;
    end
    if (!payload_only) begin
      if (cand.distortion !== exp.distortion) begin
        fail($sformatf("distortion %0d, expected %0d", cand.distortion, exp.distortion));
      end
      if (cand.cost !== exp.cost) begin
        fail($sformatf("cost %0d, expected %0d", cand.cost, exp.cost));
      end
      return;
    end
    for (int comp = 0; comp < 3; comp++) begin
      if (cand.code.comp[comp].val !== exp.code.comp[comp].val) begin
        fail($sformatf(
             "component %0d levels %h, expected %h",
             comp,
             cand.code.comp[comp].val,
             exp.code.comp[comp].val
             ));
      end
      if (cand.code.comp[comp].len !== exp.code.comp[comp].len ||
          cand.code.comp[comp].k !== exp.code.comp[comp].k) begin
        fail($sformatf(
             "component %0d lengths %h k %h, expected %h k %h",
             comp,
             cand.code.comp[comp].len,
             cand.code.comp[comp].k,
             exp.code.comp[comp].len,
             exp.code.comp[comp].k
             ));
      end
    end
    if (cand.code !== exp.code) begin
      fail($sformatf("code %h, expected %h", cand.code, exp.code));
    end
    if (cand.recon !== exp.recon) begin
      fail($sformatf("recon %h, expected %h", cand.recon, exp.recon));
    end
  endtask

  // The testbench's own reference and the package's inverse functions must
  // both agree with the model on every traced block.
  task automatic check_model(input cand_t reference, input window_t above, input logic above_valid,
                             input int qp);
    sch_blk_t rebuilt;
    if (model_held.cost == '1) begin
      fail("the model offers no transform candidate");
      return;
    end
    if (reference.code !== model_held.code || reference.recon !== model_held.recon ||
        reference.cost !== model_held.cost || reference.distortion !== model_held.distortion) begin
      fail($sformatf(
           "testbench reference and model disagree: cost %0d/%0d, distortion %0d/%0d",
           reference.cost,
           model_held.cost,
           reference.distortion,
           model_held.distortion
           ));
    end
    rebuilt = package_recon(model_held.code, above, above_valid, qp, depth);
    if (rebuilt !== model_held.recon) begin
      fail($sformatf("package inverse gives %h, model %h", rebuilt, model_held.recon));
    end
  endtask

  int unsigned last_slot = 0;

  // Runs just after a rising edge on the values the edge sampled.
  task automatic sample ();
    if (!rst_n) begin
      dropped += expected.size();
      expected.delete();
      held_exp.delete();
      was_valid = 1'b0;
      last_slot = 0;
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
      exp = expect_xform(nbr.pix, nbr.above, nbr.above_valid, int'(nbr.qp), nbr.k, depth, nbr.tag);
      if (MODEL) begin
        check_model(exp, nbr.above, nbr.above_valid, int'(nbr.qp));
        exp.code       = model_held.code;
        exp.recon      = model_held.recon;
        exp.cost       = model_held.cost;
        exp.distortion = model_held.distortion;
        model_blocks++;
      end
      // a block taken into the skid register starts four clocks after the
      // block before
      exp.taken_cycle = last_slot != 0 && last_slot + BlockClocks > cycle ?
          last_slot + BlockClocks : cycle;
      last_slot = exp.taken_cycle;
      if (exp.escape) escapes++;
      if (exp.below) below_escape++;
      if (exp.clamped) clamps++;
      if (nbr.above_valid) later_blocks++;
      else row0_blocks++;
      qp_seen[depth==10][nbr.qp] = 1'b1;
      expected.push_back(exp);
      accepted++;
    end

    // The candidate is counted from the edge that set valid, one before the
    // first edge that samples it.
    if (cand.valid && !was_valid && expected.size() != 0 && measure_latency) begin
      int unsigned latency;
      latency = cycle - expected[0].taken_cycle - 1;
      if (latency > largest_latency) largest_latency = latency;
      if (latency > LatencyLimit) begin
        fail($sformatf("candidate %0d clocks after its block", latency));
      end
    end
    was_valid = cand.valid && !cand.ready;

    if (cand.valid && !cand.ready) stalls++;
    if (cand.retire) begin
      if (held_exp.size() == 0) begin
        fail("retire without a candidate held");
      end else begin
        payload_only = 1'b1;
        compare(held_exp.pop_front());
      end
    end
    if (cand.valid && cand.ready) begin
      if (expected.size() == 0) begin
        fail("candidate without a block");
      end else begin
        payload_only = 1'b0;
        compare(expected[0]);
        held_exp.push_back(expected.pop_front());
      end
      given++;
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned valid_percent;
  int unsigned ready_percent;
  int unsigned above_percent;
  bit          qp_sweep;
  int unsigned qp_next;
  int unsigned reset_left;
  logic        resets_enabled;

  function automatic bit chance(input int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  task automatic new_phase();
    int unsigned pick;
    pick = $urandom() % 6;
    valid_percent = (pick == 0) ? 30 : ((pick == 1) ? 70 : 100);
    case ($urandom() % 4)
      0: ready_percent = 100;
      1: ready_percent = 50;
      2: ready_percent = 80;
      default: ready_percent = 15;
    endcase
    case ($urandom() % 3)
      0: above_percent = 0;
      1: above_percent = 100;
      default: above_percent = 50;
    endcase
    qp_sweep = $urandom() % 2 == 1;
  endtask

  // Returns 0 when no block is left to send.
  function automatic bit new_block();
    sch_blk_t pix;
    window_t  above;
    int       qp_top;
    if (MODEL) return model_block();
    random_context(pix, above);
    qp_top          = 2 * depth - 1;
    nbr.pix         = pix;
    nbr.above       = above;
    nbr.above_valid = chance(above_percent);
    nbr.tag         = random_tag();
    nbr.two         = 1'($urandom());
    nbr.pred        = 3'($urandom());
    if (qp_sweep) begin
      nbr.qp  = QpW'(qp_next % (qp_top + 1));
      qp_next = qp_next + 1;
    end else begin
      nbr.qp = QpW'($urandom() % (qp_top + 1));
    end
    for (int comp = 0; comp < 3; comp++) begin
      for (int g = 0; g < 4; g++) begin
        nbr.k[comp][g] = ($urandom() % 4 == 0) ? k_default(comp, nbr.qp) :
            KW'($urandom() % (depth + 4));
      end
    end
    return 1'b1;
  endfunction

  // Runs on the falling edge. A block is held while valid waits for ready.
  task automatic drive(input logic taken, input logic sending);
    first_cycle = 1'b0;
    if (reset_left != 0) begin
      reset_left--;
      rst_n     = 1'b0;
      nbr.valid = chance(50);
      if (reset_left == 0) begin
        // offer a block in the first cycle out of reset
        rst_n       = 1'b1;
        nbr.valid   = new_block();
        first_cycle = 1'b1;
      end
    end else if (resets_enabled && $urandom() % ResetOdds == 0) begin
      reset_left = 1 + $urandom() % 3;
      rst_n      = 1'b0;
      resets++;
    end else if (!nbr.valid || taken) begin
      nbr.valid = sending && chance(valid_percent);
      if (nbr.valid) begin
        nbr.valid = new_block();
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
    logic taken;
    @(posedge clk);
    taken = nbr.valid && nbr.ready;
    sample ();
    @(negedge clk);
    drive(taken, sending);
  endtask

  // stops the input and waits until every block has left
  task automatic drain();
    int unsigned guard;
    guard = 0;
    while ((nbr.valid || expected.size() != 0 || held_exp.size() != 0) && guard < 3000) begin
      step(1'b0);
      guard++;
    end
    if (expected.size() != 0) begin
      fail($sformatf("%0d candidates missing", expected.size()));
      expected.delete();
    end
  endtask

  // Input always valid and the candidate always taken: blocks must follow
  // each other within four clocks, each candidate within the latency limit.
  task automatic throughput();
    int unsigned taken_before;
    int unsigned last_count;
    int unsigned last_cycle;
    int unsigned largest_gap;
    bit          seen;
    drain();
    ready_percent   = 100;
    valid_percent   = 100;
    resets_enabled  = 1'b0;
    measure_latency = 1'b1;
    taken_before    = accepted;
    last_count      = accepted;
    last_cycle      = 0;
    largest_gap     = 0;
    seen            = 1'b0;
    for (int c = 0; c < ThroughputCycles; c++) begin
      step(1'b1);
      if (accepted != last_count) begin
        if (seen && cycle - last_cycle > largest_gap) largest_gap = cycle - last_cycle;
        seen       = 1'b1;
        last_cycle = cycle;
        last_count = accepted;
      end
    end
    if (largest_gap > BlockClocks || accepted - taken_before < ThroughputCycles / BlockClocks - 1)
        begin
      fail($sformatf(
           "%0d blocks in %0d clocks, largest gap %0d clocks",
           accepted - taken_before,
           ThroughputCycles,
           largest_gap
           ));
    end else begin
      $display("throughput: %0d blocks in %0d clocks, largest gap %0d clocks",
               accepted - taken_before, ThroughputCycles, largest_gap);
    end
    drain();
    measure_latency = 1'b0;
    resets_enabled  = 1'b1;
  endtask

  int unsigned seed;

  // Frames of 64x8 slices, at each depth a few under rate control and one at
  // every fixed QP. The first of each depth also measures the throughput.
  task automatic run_model();
    int count;
    int bpp;
    int frame_w;
    for (int d = 0; d < depth_count; d++) begin
      for (int q = -RATE_FRAMES; q < 2 * depths[d]; q++) begin
        bpp = (depths[d] == 10) ? 10 : ((model_frames % 2 == 0) ? 8 : 6);
        frame_w = (model_frames % 2 == 0) ? 128 : 160;
        count = xf_model_encode(
            depths[d],
            bpp,
            frame_w,
            16,
            64,
            8,
            (q < 0) ? -1 : q,
            model_frames % 5,
            seed + model_frames
        );
        if (count <= 0) begin
          fail($sformatf("model encoded no blocks at depth %0d, QP %0d", depths[d], q));
          continue;
        end
        model_frames++;
        set_depth(depths[d]);
        model_count = count;
        model_index = 0;
        if (q == -RATE_FRAMES) begin
          throughput();
        end else begin
          new_phase();
          while (model_index < model_count || nbr.valid) begin
            step(1'b1);
          end
          drain();
        end
      end
    end
  endtask

  int unsigned random_start;
  int unsigned qp_missing;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("START sch_ev_xform_tb: SCH_HAS_10BIT %0d BLOCKS %0d seed %0d", SCH_HAS_10BIT, BLOCKS,
             seed);

    depths          = '{8, 10};
    depth_count     = SCH_HAS_10BIT ? 2 : 1;

    rst_n           = 1'b0;
    nbr.valid       = 1'b0;
    nbr.pix         = '0;
    nbr.tag         = '0;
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
    measure_latency = 1'b0;
    was_valid       = 1'b0;
    qp_next         = 0;
    set_depth(8);
    new_phase();

    if (MODEL) begin
      run_model();
    end else begin
      for (int d = 0; d < depth_count; d++) begin
        set_depth(depths[d]);
        above_percent = 50;
        throughput();
      end

      random_start = accepted;
      while (accepted < random_start + BLOCKS) begin
        set_depth(depths[$urandom()%depth_count]);
        new_phase();
        for (
            int b = accepted; accepted < b + PhaseBlocks && accepted < random_start + BLOCKS;
        ) begin
          step(1'b1);
        end
        drain();
      end

      for (int k = 0; k < Kinds; k++) begin
        if (kind_count[k] == 0) begin
          fail($sformatf("no block of kind %0d", k));
        end
      end
    end
    qp_missing = 0;
    for (int d = 0; d < depth_count; d++) begin
      for (int qp = 0; qp < 2 * depths[d]; qp++) begin
        if (!qp_seen[d][qp]) qp_missing++;
      end
    end
    if (stalls == 0 || resets == 0 || first_offers == 0 || escapes == 0 || below_escape == 0 ||
        clamps == 0 ||
        row0_blocks == 0 || later_blocks == 0 || qp_missing != 0) begin
      fail($sformatf(
           "stimulus too weak: %0d stalls, %0d resets, %0d first, %0d escapes, %0d one below, %0d clamps, %0d/%0d rows, %0d QPs missing",
           stalls,
           resets,
           first_offers,
           escapes,
           below_escape,
           clamps,
           row0_blocks,
           later_blocks,
           qp_missing
           ));
    end
    if (MODEL && model_blocks == 0) begin
      fail("no model block was compared");
    end
    if (errors == 0 && given + dropped == accepted) begin
      $display(
          "PASS sch_ev_xform_tb: %0d blocks, %0d from %0d model frames, %0d with escapes, %0d one below, %0d clamped, %0d resets, latency %0d",
          accepted, model_blocks, model_frames, escapes, below_escape, clamps, resets,
          largest_latency);
    end else begin
      $display("FAIL sch_ev_xform_tb: %0d errors, %0d blocks taken, %0d candidates, %0d dropped",
               errors, accepted, given, dropped);
    end
    $finish;
  end

endmodule
