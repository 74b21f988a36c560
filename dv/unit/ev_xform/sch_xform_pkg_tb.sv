// =============================================================================
// sch_xform_pkg_tb.sv : transform package functions against the format
// =============================================================================

module sch_xform_pkg_tb
  import sch_pkg::*;
  import sch_pred_pkg::*;
  import sch_xform_pkg::*;
#(
    parameter int VECTORS = 200000
);

  localparam int ErrorLimit = 10;
  localparam int LevelMax = 1 << (LevelW - 1);
  localparam int ShiftTop = 10;

  int unsigned errors = 0;
  int unsigned extremes = 0;
  int unsigned clamps = 0;
  int unsigned unclamped = 0;

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_xform_pkg_tb: %s", message);
    $error("%s", message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "too many errors");
    end
  endtask

  function automatic int draw(int low, int high);
    return low + int'($urandom() % (high - low + 1));
  endfunction

  function automatic longint mf_of(int freq);
    return (freq % 2 == 1) ? 14654 : 23170;
  endfunction

  // ===========================================================================
  // Inverse direction
  // ===========================================================================

  // Any level a decoder can parse, 14-bit two's complement, at every shift up
  // to that of QP 19. Each vector draws its levels within its own span, so
  // that small spans reconstruct without the clamp.
  function automatic int draw_level(int span);
    if ($urandom() % 8 == 0) return ($urandom() % 2 == 1) ? LevelMax - 1 : -LevelMax;
    return draw(-span, span - 1);
  endfunction

  task automatic check_inverse();
    int         level   [4][2];
    int         s;
    int         comp;
    logic       depth10;
    int         top;
    int         low;
    int         pred;
    xf_dq_t     dq      [4][2];
    xf_ihaar4_t lifted;
    xf_icore4_t rows;
    bit         extreme;
    int         span;
    span    = LevelMax >> draw(0, LevelW - 2);
    s       = ($urandom() % 3 == 0) ? ShiftTop : draw(0, ShiftTop);
    comp    = draw(0, 2);
    depth10 = 1'($urandom());
    top     = depth10 ? 1023 : 255;
    low     = (comp == 0) ? 0 : -top;
    pred    = draw(low, top);
    extreme = 1'b0;
    for (int freq = 0; freq < 4; freq++) begin
      for (int d = 0; d < 2; d++) begin
        longint expected;
        level[freq][d] = draw_level(span);
        if (level[freq][d] == -LevelMax) extreme = 1'b1;
        dq[freq][d] = xf_dequant_mul(LevelW'(level[freq][d]), freq, ShiftW'(s));
        expected = longint'(level[freq][d]) * mf_of(freq) * (longint'(1) << s);
        if (longint'(dq[freq][d]) != expected) begin
          fail(
              $sformatf(
              "dequant of %0d at s %0d: %0d, expected %0d", level[freq][d], s, dq[freq][d], expected
              ));
        end
      end
    end
    if (extreme) extremes++;
    for (int line = 0; line < 2; line++) begin
      longint a[4];
      longint x[4];
      for (int freq = 0; freq < 4; freq++) begin
        longint v[2];
        v[0] = longint'(level[freq][0]) * mf_of(freq) * (longint'(1) << s);
        v[1] = longint'(level[freq][1]) * mf_of(freq) * (longint'(1) << s);
        a[freq] = (line == 0) ? v[0] + v[1] : v[0] - v[1];
        lifted[freq] = xf_haar_inv(dq[freq][0], dq[freq][1], 1'(line));
        if (longint'(lifted[freq]) != a[freq]) begin
          fail($sformatf(
               "inverse Haar line %0d frequency %0d: %0d, expected %0d",
               line,
               freq,
               lifted[freq],
               a[freq]
               ));
        end
      end
      x[0] = a[0] + 2 * a[1] + a[2] + a[3];
      x[1] = a[0] + a[1] - a[2] - 2 * a[3];
      x[2] = a[0] - a[1] - a[2] + 2 * a[3];
      x[3] = a[0] - 2 * a[1] + a[2] - a[3];
      rows = xf_core_inv(lifted);
      for (int j = 0; j < 4; j++) begin
        longint   value;
        sch_smp_t recon;
        if (longint'(rows[j]) != x[j]) begin
          fail($sformatf(
               "inverse core line %0d column %0d: %0d, expected %0d", line, j, rows[j], x[j]));
        end
        value = longint'(pred) + ((x[j] + 32768) >>> 16);
        if (value < low || value > top) clamps++;
        else unclamped++;
        if (value < low) value = low;
        if (value > top) value = top;
        recon = xf_recon(rows[j], SmpW'(pred), comp, depth10);
        if (longint'(recon) != value) begin
          fail($sformatf(
               "recon of %0d with prediction %0d: %0d, expected %0d", x[j], pred, recon, value));
        end
      end
    end
  endtask

  // ===========================================================================
  // Forward direction
  // ===========================================================================

  task automatic check_forward();
    int              comp;
    logic            depth10;
    int              top;
    int              low;
    int              p1      [4];
    int              pred;
    int              s;
    int              r       [2] [4];
    longint          t       [2] [4];
    xf_core4_t       core    [2];
    sch_smp_t  [3:0] upper;
    comp    = draw(0, 2);
    depth10 = 1'($urandom());
    top     = depth10 ? 1023 : 255;
    low     = (comp == 0) ? 0 : -top;
    s       = draw(0, (comp == 0) ? (depth10 ? 9 : 7) : (depth10 ? 10 : 8));

    for (int j = 0; j < 4; j++) begin
      p1[j]    = ($urandom() % 4 == 0) ? (($urandom() % 2 == 1) ? top : low) : draw(low, top);
      upper[j] = SmpW'(p1[j]);
    end
    pred = (p1[0] + p1[1] + p1[2] + p1[3] + 2) >>> 2;
    if (xf_half_pred(upper, 1'b1, comp, depth10) != SmpW'(pred)) begin
      fail($sformatf(
           "half prediction %0d, expected %0d", xf_half_pred(upper, 1'b1, comp, depth10), pred));
    end
    if (xf_half_pred(upper, 1'b0, comp, depth10) != comp_mid(comp, depth10)) begin
      fail("half prediction without a line pair above is not the midpoint");
    end

    for (int line = 0; line < 2; line++) begin
      xf_res4_t residual;
      for (int j = 0; j < 4; j++) begin
        int x;
        x = ($urandom() % 4 == 0) ? (($urandom() % 2 == 1) ? top : low) : draw(low, top);
        r[line][j] = x - pred;
        residual[j] = SmpW'(r[line][j]);
      end
      t[line][0] = r[line][0] + r[line][1] + r[line][2] + r[line][3];
      t[line][1] = 2 * r[line][0] + r[line][1] - r[line][2] - 2 * r[line][3];
      t[line][2] = r[line][0] - r[line][1] - r[line][2] + r[line][3];
      t[line][3] = r[line][0] - 2 * r[line][1] + 2 * r[line][2] - r[line][3];
      core[line] = xf_core_fwd(residual);
      for (int freq = 0; freq < 4; freq++) begin
        if (longint'(core[line][freq]) != t[line][freq]) begin
          fail($sformatf(
               "core line %0d frequency %0d: %0d, expected %0d",
               line,
               freq,
               core[line][freq],
               t[line][freq]
               ));
        end
      end
    end

    for (int freq = 0; freq < 4; freq++) begin
      for (int d = 0; d < 2; d++) begin
        longint     coef;
        longint     magnitude;
        longint     level;
        xf_coef_t   haar;
        sch_level_t got;
        coef = (d == 0) ? t[0][freq] + t[1][freq] : t[0][freq] - t[1][freq];
        haar = (d == 0) ? xf_haar_sum(core[0][freq], core[1][freq]) :
            xf_haar_diff(core[0][freq], core[1][freq]);
        if (longint'(haar) != coef) begin
          fail($sformatf("Haar %0d frequency %0d: %0d, expected %0d", d, freq, haar, coef));
        end
        magnitude = ((coef < 0 ? -coef : coef) * mf_of(freq) + (longint'(21845) << s)) >> (16 + s);
        level = coef < 0 ? -magnitude : magnitude;
        got = xf_quant_round(xf_quant_mul(haar, freq), haar < 0, ShiftW'(s));
        if (longint'(got) != level) begin
          fail($sformatf("level of %0d at s %0d: %0d, expected %0d", coef, s, got, level));
        end
        if (level >= (longint'(1) << (depth10 ? 13 : 11)) ||
            -level >= (longint'(1) << (depth10 ? 13 : 11))) begin
          fail($sformatf("level %0d of coefficient %0d reaches 2^(N+3)", level, coef));
        end
      end
    end
  endtask

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("START sch_xform_pkg_tb: VECTORS %0d seed %0d", VECTORS, seed);
    for (int n = 0; n < VECTORS; n++) begin
      check_inverse();
      check_forward();
    end
    if (extremes == 0 || clamps == 0 || unclamped == 0) begin
      fail($sformatf(
           "stimulus too weak: %0d extreme levels, %0d clamped, %0d unclamped",
           extremes,
           clamps,
           unclamped
           ));
    end
    if (errors == 0) begin
      $display(
          "PASS sch_xform_pkg_tb: %0d vectors, %0d with the level -2^13, %0d clamped, %0d unclamped",
          VECTORS, extremes, clamps, unclamped);
    end else begin
      $display("FAIL sch_xform_pkg_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
