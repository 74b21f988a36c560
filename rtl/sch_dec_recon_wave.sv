// =============================================================================
// sch_dec_recon_wave.sv : DPCM wavefront and block assembly
// =============================================================================

module sch_dec_recon_wave
  import sch_pkg::*;
  import sch_pred_pkg::*;
  import sch_xform_pkg::*;
  import sch_dec_recon_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     pre_valid,
    input  rc_pre_t  pre,
    output logic     pre_take,
    input  logic     out_ready,
    output logic     done,
    output rc_info_t done_info,
    output sch_blk_t done_pix
);

  // ===========================================================================
  // Transform rebuild and predictor choice
  // ===========================================================================

  rc_pre_dpcm_t  pre_dpcm;
  rc_pre_xform_t pre_xform;
  sch_blk_t      pre_pix;
  rc_blk_dpcm_t  next_dpcm;
  rc_blk_t       next_blk;
  sch_blk_t      xform_pix;

  assign pre_dpcm  = pre.body[$bits(rc_pre_dpcm_t)-1:0];
  assign pre_xform = pre.body[$bits(rc_pre_xform_t)-1:0];
  assign pre_pix   = pre.body[$bits(sch_blk_t)-1:0];

  always_comb begin
    xform_pix = '0;
    for (int comp = 0; comp < 3; comp++) begin
      for (int half = 0; half < 2; half++) begin
        for (int line = 0; line < 2; line++) begin
          rc_core4_t x;
          x = rc_core_inv(pre_xform.haar[comp][half][line]);
          for (int j = 0; j < 4; j++) begin
            xform_pix[BlockW*line+4*half+j] = set_comp(
              xform_pix[BlockW*line+4*half+j],
              comp,
              rc_recon(
                x[j], pre_xform.half_pred[comp][half], comp, pre.depth10)
            );
          end
        end
      end
    end
  end

  always_comb begin
    next_blk                 = '0;
    next_blk.info.tag        = pre.tag;
    next_blk.info.mode       = pre.mode;
    next_blk.info.qp         = pre.block_qp;
    next_blk.info.bp_refused = pre.bp_refused;
    next_blk.dpcm            = pre.mode == ModeDpcm;
    next_blk.depth10         = pre.depth10;
    next_blk.left_edge       = pre.left_edge;
    next_blk.pred            = pre.above ? pick_predictor(pre_dpcm.error) : 3'd1;
    for (int comp = 0; comp < 3; comp++) begin
      for (int i = 0; i < BlockPixels; i++) begin
        next_dpcm.delta[comp][i] = dpcm_delta(pre_dpcm.level[comp][i], pre.shift[comp]);
      end
    end
    for (int x = 0; x <= BlockW; x++) begin
      next_dpcm.upper[x] = pre.above ? pre_dpcm.upper[x] : ycc_midpoint(pre.depth10);
    end
    case (pre.mode)
      ModeDpcm:  next_blk.body = RcBlkBodyW'(next_dpcm);
      ModeXform: next_blk.body = RcBlkBodyW'(xform_pix);
      default:   next_blk.body = RcBlkBodyW'(pre_pix);
    endcase
  end

  // ===========================================================================
  // Step control
  // ===========================================================================

  // Line 0 reconstructs one column pair per step and line 1 follows one step
  // behind, so a block takes four steps and the next block's line 0 runs
  // while line 1 finishes.
  logic           advance;
  logic           l0_valid;
  logic     [1:0] l0_pair;
  rc_blk_t        l0;
  logic           l1_valid;
  rc_pair_t       l1;

  assign advance  = !(l1_valid && l1.pair == 2'd3 && !out_ready);
  assign pre_take = advance && pre_valid && (!l0_valid || l0_pair == 2'd3);
  assign done     = advance && l1_valid && l1.pair == 2'd3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l0_valid <= 1'b0;
      l0_pair  <= '0;
      l1_valid <= 1'b0;
    end else if (advance) begin
      l1_valid <= l0_valid;
      if (!l0_valid || l0_pair == 2'd3) begin
        l0_valid <= pre_valid;
        l0_pair  <= '0;
      end else begin
        l0_pair <= l0_pair + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pre_take) l0 <= next_blk;
  end

  // ===========================================================================
  // Line 0
  // ===========================================================================

  rc_blk_dpcm_t       l0_dpcm;
  sch_blk_t           l0_pix;
  sch_ycc_t           l0_left;
  sch_ycc_t     [1:0] l0_out;
  logic               l0_first;

  assign l0_dpcm  = l0.body[$bits(rc_blk_dpcm_t)-1:0];
  assign l0_pix   = l0.body[$bits(sch_blk_t)-1:0];

  assign l0_first = l0.left_edge && l0_pair == '0;

  always_comb begin
    l0_out = '0;
    for (int comp = 0; comp < 3; comp++) begin
      sch_smp_t a, b, c, r0, r1;
      int unsigned x;
      x = 2 * int'(l0_pair);
      b = get_comp(l0_dpcm.upper[x+1], comp);
      c = get_comp(l0_dpcm.upper[x], comp);
      a = get_comp(l0_left, comp);
      if (l0_first) begin
        a = b;
        c = b;
      end
      r0 = dpcm_sample(l0.pred, a, b, c, l0_dpcm.delta[comp][x], comp, l0.depth10);

      b = get_comp(l0_dpcm.upper[x+2], comp);
      c = get_comp(l0_dpcm.upper[x+1], comp);
      r1 = dpcm_sample(l0.pred, r0, b, c, l0_dpcm.delta[comp][x+1], comp, l0.depth10);

      l0_out[0] = set_comp(l0_out[0], comp, l0.dpcm ? r0 : get_comp(l0_pix[x], comp));
      l0_out[1] = set_comp(l0_out[1], comp, l0.dpcm ? r1 : get_comp(l0_pix[x+1], comp));
    end
  end

  sch_line_t line0;

  always_ff @(posedge clk) begin
    if (advance && l0_valid) begin
      l0_left            <= l0_out[1];
      line0[2*l0_pair]   <= l0_out[0];
      line0[2*l0_pair+1] <= l0_out[1];
      l1.info            <= l0.info;
      l1.pair            <= l0_pair;
      l1.dpcm            <= l0.dpcm;
      l1.depth10         <= l0.depth10;
      l1.left_edge       <= l0.left_edge;
      l1.pred            <= l0.pred;
      l1.own             <= {l0_pix[BlockW+2*l0_pair+1], l0_pix[BlockW+2*l0_pair]};
      l1.upper           <= l0_out;
      for (int comp = 0; comp < 3; comp++) begin
        l1.delta[comp] <= {
          l0_dpcm.delta[comp][BlockW+2*l0_pair+1], l0_dpcm.delta[comp][BlockW+2*l0_pair]
        };
      end
    end
  end

  // ===========================================================================
  // Line 1
  // ===========================================================================

  sch_ycc_t       l1_left;
  sch_ycc_t       l1_up_left;
  sch_ycc_t [1:0] l1_out;
  logic           l1_first;

  assign l1_first = l1.left_edge && l1.pair == '0;

  always_comb begin
    l1_out = '0;
    for (int comp = 0; comp < 3; comp++) begin
      sch_smp_t a, b, c, s0, s1;
      b = get_comp(l1.upper[0], comp);
      c = get_comp(l1_up_left, comp);
      a = get_comp(l1_left, comp);
      if (l1_first) begin
        a = b;
        c = b;
      end
      s0 = dpcm_sample(l1.pred, a, b, c, l1.delta[comp][0], comp, l1.depth10);

      b = get_comp(l1.upper[1], comp);
      c = get_comp(l1.upper[0], comp);
      s1 = dpcm_sample(l1.pred, s0, b, c, l1.delta[comp][1], comp, l1.depth10);

      l1_out[0] = set_comp(l1_out[0], comp, l1.dpcm ? s0 : get_comp(l1.own[0], comp));
      l1_out[1] = set_comp(l1_out[1], comp, l1.dpcm ? s1 : get_comp(l1.own[1], comp));
    end
  end

  sch_line_t line1;

  always_ff @(posedge clk) begin
    if (advance && l1_valid) begin
      l1_left            <= l1_out[1];
      l1_up_left         <= l1.upper[1];
      line1[2*l1.pair]   <= l1_out[0];
      line1[2*l1.pair+1] <= l1_out[1];
    end
  end

  // ===========================================================================
  // Finished block
  // ===========================================================================

  always_comb begin
    done_info = l1.info;
    for (int x = 0; x < BlockW; x++) begin
      done_pix[x]        = line0[x];
      done_pix[BlockW+x] = line1[x];
    end
    done_pix[2*BlockW-2] = l1_out[0];
    done_pix[2*BlockW-1] = l1_out[1];
  end

endmodule
