// =============================================================================
// sch_dec_recon_sample_tb.sv : wavefront sample arithmetic against the format
// =============================================================================

module sch_dec_recon_sample_tb
  import sch_pkg::*;
  import sch_pred_pkg::*;
  import sch_dec_recon_pkg::*;
#(
    parameter int VECTORS = 400000
);

  localparam int ErrorLimit = 10;

  int unsigned errors = 0;
  int unsigned clamped_high = 0;
  int unsigned clamped_low = 0;
  int unsigned clamped_predictions = 0;
  int unsigned saturated = 0;
  int unsigned predictor_count[8];

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_dec_recon_sample_tb: %s", message);
    $error("%s", message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "too many errors");
    end
  endtask

  // Neighbour anywhere in the stored width of its component, often at an end
  // of the component range or of the width
  function automatic sch_smp_t neighbour(int comp, logic depth10);
    int low;
    int high;
    int wide_low;
    low      = int'(comp_low(comp, depth10));
    high     = int'(comp_high(comp, depth10));
    wide_low = comp == 0 ? 0 : -1024;
    case ($urandom() % 8)
      0: return SmpW'(low + int'($urandom() % 4));
      1: return SmpW'(high - int'($urandom() % 4));
      2: return SmpW'(wide_low + int'($urandom() % (1024 - wide_low)));
      default: return SmpW'(low + int'($urandom() % (high - low + 1)));
    endcase
  endfunction

  // Level of any parsed width, mostly small as in coded blocks
  function automatic rc_level_t level();
    case ($urandom() % 7)
      0:
      return $urandom() % 2 ? rc_level_t'(2 ** (RcLevelW - 1) - 1) : rc_level_t'(-(2 ** (RcLevelW - 1)));
      1: return rc_level_t'($urandom());
      2: return rc_level_t'(sch_level_t'($urandom()));
      default: return rc_level_t'(int'($urandom() % 65) - 32);
    endcase
  endfunction

  // clamp(pred + q 2^s) in integers, as the slice format specification gives it
  function automatic sch_smp_t reference(logic [2:0] pred, sch_smp_t a, sch_smp_t b, sch_smp_t c,
                                         rc_level_t q, logic [ShiftW-1:0] s, int comp,
                                         logic depth10);
    longint sum;
    sum = longint'(dpcm_predict(pred, a, b, c, comp, depth10)) + longint'(q) * (longint'(1) << s);
    if (sum < longint'(comp_low(comp, depth10))) return comp_low(comp, depth10);
    if (sum > longint'(comp_high(comp, depth10))) return comp_high(comp, depth10);
    return SmpW'(sum);
  endfunction

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("START sch_dec_recon_sample_tb: %0d sample pairs", VECTORS);

    for (int vector = 0; vector < VECTORS; vector++) begin
      logic [2:0] pred;
      logic depth10;
      int comp;
      logic [ShiftW-1:0] shift;
      sch_smp_t a, b0, c0, b1, r0, r1, fast0, fast1, predicted;
      rc_level_t q0, q1;
      rc_delta_t d0, d1;

      pred    = 3'($urandom() % 8);
      depth10 = 1'($urandom());
      comp    = int'($urandom() % 3);
      shift   = ShiftW'($urandom() % (depth10 ? 11 : 9));
      a       = neighbour(comp, depth10);
      b0      = neighbour(comp, depth10);
      c0      = neighbour(comp, depth10);
      b1      = neighbour(comp, depth10);
      q0      = level();
      q1      = level();
      predictor_count[pred]++;

      // two chained samples, the second with the first as its left neighbour
      r0    = reference(pred, a, b0, c0, q0, shift, comp, depth10);
      r1    = reference(pred, r0, b1, b0, q1, shift, comp, depth10);
      d0    = dpcm_delta(q0, shift);
      d1    = dpcm_delta(q1, shift);
      fast0 = dpcm_sample(pred, a, b0, c0, d0, comp, depth10);
      fast1 = dpcm_sample(pred, fast0, b1, b0, d1, comp, depth10);

      if (fast0 != r0 || fast1 != r1) begin
        fail($sformatf(
             "pred %0d comp %0d depth10 %0d s %0d a %0d b %0d %0d c %0d q %0d %0d: %0d %0d, expected %0d %0d",
             pred,
             comp,
             depth10,
             shift,
             a,
             b0,
             b1,
             c0,
             q0,
             q1,
             fast0,
             fast1,
             r0,
             r1
             ));
      end

      // cases the vectors must reach
      if (r0 == comp_high(comp, depth10)) clamped_high++;
      if (r0 == comp_low(comp, depth10)) clamped_low++;
      predicted = dpcm_predict(pred, a, b0, c0, comp, depth10);
      if (predicted != dpcm_predict(pred, a, b0, c0, comp, 1'b1)) clamped_predictions++;
      if ((RcLevelW + 11)'(q0) <<< shift != (RcLevelW + 11)'(d0)) saturated++;
    end

    if (clamped_high == 0 || clamped_low == 0 || clamped_predictions == 0 || saturated == 0) begin
      fail($sformatf(
           "vectors too weak: high %0d, low %0d, clamped 8-bit predictions %0d, saturated steps %0d",
           clamped_high,
           clamped_low,
           clamped_predictions,
           saturated
           ));
    end
    for (int index = 0; index < 8; index++) begin
      if (predictor_count[index] == 0) fail($sformatf("predictor %0d never drawn", index));
    end
    if (errors == 0) begin
      $display(
          "PASS sch_dec_recon_sample_tb: %0d sample pairs, %0d high, %0d low, %0d clamped 8-bit predictions, %0d saturated steps",
          VECTORS, clamped_high, clamped_low, clamped_predictions, saturated);
    end
    $finish;
  end

endmodule
