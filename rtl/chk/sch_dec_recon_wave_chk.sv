// =============================================================================
// sch_dec_recon_wave_chk.sv : DPCM wavefront arithmetic checker
// =============================================================================

module sch_dec_recon_wave_chk
  import sch_pkg::*;
  import sch_pred_pkg::*;
  import sch_dec_recon_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       pre_take,
    input logic                       pre_dpcm,
    input logic     [2:0][ShiftW-1:0] pre_shift,
    input logic                       l0_valid,
    input logic     [1:0]             l0_pair,
    input sch_ycc_t                   l0_left,
    input sch_ycc_t [1:0]             l0_out,
    input logic                       l1_valid,
    input sch_ycc_t                   l1_left,
    input sch_ycc_t                   l1_up_left,
    input sch_ycc_t [1:0]             l1_out,
    // records of which the steps read only some fields
    /* verilator lint_off UNUSEDSIGNAL */
    input rc_blk_t                    l0,
    input rc_pair_t                   l1
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ===========================================================================
  // Reference step
  // ===========================================================================

  // Prediction and reconstruction as the slice format states them
  function automatic sch_smp_t reference(logic [2:0] pred, sch_smp_t a, sch_smp_t b, sch_smp_t c,
                                         rc_delta_t delta, int comp, logic depth10);
    logic signed [StepW-1:0] sum;
    sum = StepW'(dpcm_predict(pred, a, b, c, comp, depth10)) + StepW'(delta);
    if (sum > StepW'(comp_high(comp, depth10))) return comp_high(comp, depth10);
    if (sum < StepW'(comp_low(comp, depth10))) return comp_low(comp, depth10);
    return SmpW'(sum);
  endfunction

  rc_blk_dpcm_t l0_dpcm;
  sch_ycc_t [1:0] l0_expect;
  sch_ycc_t [1:0] l1_expect;

  assign l0_dpcm = l0.body[$bits(rc_blk_dpcm_t)-1:0];

  always_comb begin
    l0_expect = '0;
    for (int comp = 0; comp < 3; comp++) begin
      sch_smp_t a, b, c, r0, r1;
      int unsigned x;
      x = 2 * int'(l0_pair);
      a = get_comp(l0_left, comp);
      b = get_comp(l0_dpcm.upper[x+1], comp);
      c = get_comp(l0_dpcm.upper[x], comp);
      if (l0.left_edge && l0_pair == '0) begin
        a = b;
        c = b;
      end
      r0 = reference(l0.pred, a, b, c, l0_dpcm.delta[comp][x], comp, l0.depth10);
      c = b;
      b = get_comp(l0_dpcm.upper[x+2], comp);
      r1 = reference(l0.pred, r0, b, c, l0_dpcm.delta[comp][x+1], comp, l0.depth10);
      l0_expect[0] = set_comp(l0_expect[0], comp, r0);
      l0_expect[1] = set_comp(l0_expect[1], comp, r1);
    end
  end

  always_comb begin
    l1_expect = '0;
    for (int comp = 0; comp < 3; comp++) begin
      sch_smp_t a, b, c, s0, s1;
      a = get_comp(l1_left, comp);
      b = get_comp(l1.upper[0], comp);
      c = get_comp(l1_up_left, comp);
      if (l1.left_edge && l1.pair == '0) begin
        a = b;
        c = b;
      end
      s0 = reference(l1.pred, a, b, c, l1.delta[comp][0], comp, l1.depth10);
      s1 = reference(l1.pred, s0, get_comp(l1.upper[1], comp), b, l1.delta[comp][1], comp,
                     l1.depth10);
      l1_expect[0] = set_comp(l1_expect[0], comp, s0);
      l1_expect[1] = set_comp(l1_expect[1], comp, s1);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The saturated steps equal recon_pow2 only while its sum cannot wrap.
  a_shift_range :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) pre_take && pre_dpcm |-> pre_shift[0] <= 10 && pre_shift[1] <= 10 && pre_shift[2] <= 10)
  else $error("%m: DPCM shift above 10");

  a_line0_step :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) l0_valid && l0.dpcm |-> l0_out == l0_expect)
  else $error("%m: line 0 pair %0d differs from the reference step", l0_pair);

  a_line1_step :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) l1_valid && l1.dpcm |-> l1_out == l1_expect)
  else $error("%m: line 1 pair %0d differs from the reference step", l1.pair);

endmodule
