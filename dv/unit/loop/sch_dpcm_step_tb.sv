// =============================================================================
// sch_dpcm_step_tb.sv : fast DPCM column arithmetic against the predictor
// =============================================================================

module sch_dpcm_step_tb
  import sch_pkg::*;
  import sch_pred_pkg::*;
#(
    parameter int VECTORS = 400000
);

  localparam int ErrorLimit = 10;

  int unsigned errors = 0;
  int unsigned clamped_predictions = 0;
  int unsigned clamped_neighbours = 0;
  int unsigned ties = 0;
  int unsigned predictor_count[8];

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_dpcm_step_tb: %s", message);
    $error("%s", message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "too many errors");
    end
  endtask

  // In-range sample, often at or near an end of the range
  function automatic sch_smp_t sample (int comp, logic depth10);
    int low;
    int high;
    low  = int'(comp_low(comp, depth10));
    high = int'(comp_high(comp, depth10));
    case ($urandom() % 6)
      0: return SmpW'(low + int'($urandom() % 4));
      1: return SmpW'(high - int'($urandom() % 4));
      default: return SmpW'(low + int'($urandom() % (high - low + 1)));
    endcase
  endfunction

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("START sch_dpcm_step_tb: %0d vectors, seed %0d", VECTORS, seed);

    for (int vector = 0; vector < VECTORS; vector++) begin
      logic [       2:0] index;
      logic              depth10;
      int                comp;
      logic [ShiftW-1:0] shift;
      sch_smp_t a, b0, c0, x0, b1, c1, x1;
      sch_smp_t pred0, pred1, rec0, rec1, error0, error1, rem0, rem1, fast0, fast1;
      sch_level_t level0, level1;

      index   = 3'(1 + $urandom() % 7);
      depth10 = 1'($urandom());
      comp    = int'($urandom() % 3);
      shift   = ShiftW'($urandom() % (depth10 ? 11 : 9));
      a       = sample (comp, depth10);
      b0      = sample (comp, depth10);
      c0      = sample (comp, depth10);
      x0      = sample (comp, depth10);
      b1      = sample (comp, depth10);
      c1      = ($urandom() % 2 == 0) ? b0 : sample (comp, depth10);
      x1      = sample (comp, depth10);
      predictor_count[index]++;

      // reference: predictor, quantizer and reconstruction of the format
      pred0  = dpcm_predict(index, a, b0, c0, comp, depth10);
      level0 = quant_pow2(x0 - pred0, shift);
      rec0   = recon_pow2(pred0, level0, shift, comp, depth10);
      pred1  = dpcm_predict(index, rec0, b1, c1, comp, depth10);
      level1 = quant_pow2(x1 - pred1, shift);
      rec1   = recon_pow2(pred1, level1, shift, comp, depth10);

      // fast form of the evaluator
      error0 = dpcm_error(index, a, b0, c0, x0, comp, depth10);
      rem0   = pow2_remainder(error0, shift);
      fast0  = clamp_comp(x0 - rem0, comp, depth10);
      error1 = dpcm_error_after(index, x0, rem0, b1, c1, x1, comp, depth10);
      rem1   = pow2_remainder(error1, shift);
      fast1  = clamp_comp(x1 - rem1, comp, depth10);

      if (error0 != x0 - pred0 || fast0 != rec0 || quant_pow2(error0, shift) != level0) begin
        fail($sformatf(
             "index %0d comp %0d s %0d a %0d b %0d c %0d x %0d: error %0d rec %0d, expected %0d %0d",
             index,
             comp,
             shift,
             a,
             b0,
             c0,
             x0,
             error0,
             fast0,
             x0 - pred0,
             rec0
             ));
      end
      if (error1 != x1 - pred1 || fast1 != rec1 || quant_pow2(error1, shift) != level1) begin
        fail($sformatf(
             "odd column index %0d comp %0d s %0d left %0d b %0d c %0d x %0d: error %0d rec %0d, expected %0d %0d",
             index,
             comp,
             shift,
             rec0,
             b1,
             c1,
             x1,
             error1,
             fast1,
             x1 - pred1,
             rec1
             ));
      end

      // cases the vectors must reach
      if (x0 - rem0 != rec0) clamped_neighbours++;
      if (pred1 != dpcm_predict(
              index, rec0, b1, c1, comp, 1'b1
          ) || pred0 != dpcm_predict(
              index, a, b0, c0, comp, 1'b1
          )) begin
        clamped_predictions++;
      end
      if (shift != '0 && (rem0 == SmpW'(1) << (shift - 1'b1)) && error0 < 0) ties++;
    end

    if (clamped_neighbours == 0 || clamped_predictions == 0 || ties == 0) begin
      fail($sformatf(
           "vectors too weak: clamped neighbours %0d, clamped 8-bit predictions %0d, ties %0d",
           clamped_neighbours,
           clamped_predictions,
           ties
           ));
    end
    for (int index = 1; index < 8; index++) begin
      if (predictor_count[index] == 0) fail($sformatf("predictor %0d never drawn", index));
    end
    if (errors == 0) begin
      $display(
          "PASS sch_dpcm_step_tb: %0d column pairs, %0d clamped neighbours, %0d clamped 8-bit predictions, %0d ties",
          VECTORS, clamped_neighbours, clamped_predictions, ties);
    end
    $finish;
  end

endmodule
