// =============================================================================
// sch_ev_xform.sv : transform candidate of one block
// =============================================================================

module sch_ev_xform
  import sch_pkg::*;
  import sch_pred_pkg::*;
  import sch_xform_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1
) (
    input logic           clk,
    input logic           rst_n,
          sch_nbr_if.dst  nbr,
          sch_cfg_if.dst  cfg,
          sch_cand_if.src cand
);

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int Comps = 3;
  localparam int Groups = 4;
  localparam int Halves = 2;
  localparam int Lines = 2;
  localparam int PhaseW = 2;
  localparam int Slots = 3;
  localparam int SlotW = $clog2(Slots);
  localparam int CompW = 2;
  localparam int HeaderBits = 2;
  localparam int UpperLine = 1;

  localparam int CodeLenW = 5;
  localparam int CompLenW = GroupLenW + 2;
  // A source less its clamped reconstruction lies within twice the range of
  // a component, so the error takes one bit less than a sample.
  localparam int ErrW = SmpW - 1;
  localparam int SquareW = 2 * (ErrW - 1);
  localparam int QuarterW = SquareW + 2;
  localparam int CompDistW = QuarterW + 2;
  localparam int WeightedW = CompDistW + 4;

  typedef struct packed {
    logic [CompW-1:0]  comp;
    logic [SlotW-1:0]  slot;
    logic              depth10;
    logic [ShiftW-1:0] shift;
  } ctl_t;

  typedef struct packed {
    sch_tag_t       tag;
    logic [QpW-1:0] qp;
    sch_kctx_t      k;
  } info_t;

  typedef sch_smp_t [BlockPixels-1:0] comp_smp_t;
  typedef sch_val_t [BlockPixels-1:0] comp_val_t;
  typedef logic [Groups-1:0][GroupLenW-1:0] group_len_t;

  // ===========================================================================
  // Flow control
  // ===========================================================================

  // The stages advance together and stop only while a finished candidate
  // waits in the output register, so a component never overtakes another.
  // The register is free once its score is taken and its payload has moved
  // into the hold.
  logic flow;
  logic depth10;
  logic out_valid;
  logic out_ready;
  logic hold_ready;

  assign flow    = out_ready;
  assign depth10 = SCH_HAS_10BIT && cfg.fmt.depth10;

  // ===========================================================================
  // Input register
  // ===========================================================================

  // A block stays four clocks, issuing Y, Co and Cg in turn and resting in
  // the fourth. The skid register takes the next block whenever it is empty,
  // so that a waiting candidate or a block in progress does not hold the
  // neighbourhood store's fork.
  typedef struct packed {
    logic                  depth10;
    logic [QpW-1:0]        qp;
    sch_blk_t              pix;
    sch_ycc_t [Halves-1:0] pred;
    info_t                 info;
  } entry_t;

  logic                  in_valid;
  logic     [PhaseW-1:0] in_phase;
  logic                  in_load;
  logic                  in_fill;
  logic     [ SlotW-1:0] in_slot;
  logic     [ SlotW-1:0] next_slot;
  logic                  in_depth10;
  logic     [   QpW-1:0] in_qp;
  sch_blk_t              in_pix;
  sch_ycc_t [Halves-1:0] in_pred;
  info_t                 info        [ Slots];

  entry_t                entry_in;
  entry_t                entry_out;
  logic                  entry_valid;

  // Half predictions are formed on the way in, so the block carries two
  // pixels of them instead of the eight of the line above. An average of
  // samples lies in their range, so it fits a pixel.
  sch_smp_t              pred_in     [Halves] [Comps];
  sch_ycc_t [Halves-1:0] pred_pixel;

  always_comb begin
    for (int h = 0; h < Halves; h++) begin
      pred_pixel[h] = '0;
      for (int comp = 0; comp < Comps; comp++) begin
        sch_smp_t [3:0] upper;
        for (int j = 0; j < 4; j++) begin
          upper[j] = get_comp(nbr.above[UpperLine][NbrWinLeft+4*h+j], comp);
        end
        pred_in[h][comp] = xf_half_pred(upper, nbr.above_valid, comp, depth10);
        pred_pixel[h]    = set_comp(pred_pixel[h], comp, pred_in[h][comp]);
      end
    end
  end

  assign entry_in = '{
          depth10: depth10,
          qp: nbr.qp,
          pix: nbr.pix,
          pred: pred_pixel,
          info: '{tag: nbr.tag, qp: nbr.qp, k: nbr.k}
      };

  sch_skid #(
      .WIDTH($bits(entry_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (nbr.valid),
      .in_ready (nbr.ready),
      .in_data  (entry_in),
      .out_valid(entry_valid),
      .out_ready(in_load),
      .out_data (entry_out)
  );

  // The slot number never reaches Slots, so reads stop at the last slot
  // instead of passing the end of the array.
  function automatic info_t slot_info(logic [SlotW-1:0] slot);
    info_t held;
    held = info[0];
    for (int index = 1; index < Slots; index++) begin
      if (slot == SlotW'(index)) begin
        held = info[index];
      end
    end
    return held;
  endfunction

  assign in_load = flow && (!in_valid || in_phase == PhaseW'(Comps));
  assign in_fill = in_load && entry_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid  <= 1'b0;
      in_phase  <= '0;
      next_slot <= '0;
    end else if (in_load) begin
      in_valid <= in_fill;
      in_phase <= '0;
      if (in_fill) begin
        next_slot <= (next_slot == SlotW'(Slots - 1)) ? '0 : next_slot + 1'b1;
      end
    end else if (flow) begin
      in_phase <= in_phase + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_fill) begin
      in_slot         <= next_slot;
      in_depth10      <= entry_out.depth10;
      in_qp           <= entry_out.qp;
      in_pix          <= entry_out.pix;
      in_pred         <= entry_out.pred;
      info[next_slot] <= entry_out.info;
    end
  end

  // ===========================================================================
  // Stage 1: prediction and residuals
  // ===========================================================================

  logic                        s1_valid;
  ctl_t                        s1_ctl;
  comp_smp_t                   s1_src;
  sch_smp_t  [     Halves-1:0] s1_pred;
  xf_res_t   [BlockPixels-1:0] s1_res;

  ctl_t                        ctl_now;
  comp_smp_t                   src_now;
  sch_smp_t  [     Halves-1:0] pred_now;
  xf_res_t   [BlockPixels-1:0] res_now;

  always_comb begin
    int comp;
    comp            = int'(in_phase);
    ctl_now.comp    = CompW'(in_phase);
    ctl_now.slot    = in_slot;
    ctl_now.depth10 = in_depth10;
    ctl_now.shift   = shift_of(comp, in_qp);
    for (int h = 0; h < Halves; h++) begin
      pred_now[h] = get_comp(in_pred[h], comp);
    end
    for (int i = 0; i < BlockPixels; i++) begin
      src_now[i] = get_comp(in_pix[i], comp);
      res_now[i] = src_now[i] - pred_now[(i%BlockW)/4];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (flow) begin
      s1_valid <= in_valid && in_phase != PhaseW'(Comps);
    end
  end

  always_ff @(posedge clk) begin
    if (flow && in_valid) begin
      s1_ctl  <= ctl_now;
      s1_src  <= src_now;
      s1_pred <= pred_now;
      s1_res  <= res_now;
    end
  end

  // ===========================================================================
  // Stage 2: core transform and Haar
  // ===========================================================================

  logic                        s2_valid;
  ctl_t                        s2_ctl;
  comp_smp_t                   s2_src;
  sch_smp_t  [     Halves-1:0] s2_pred;
  xf_coef_t  [BlockPixels-1:0] s2_coef;
  xf_coef_t  [BlockPixels-1:0] coef_now;

  always_comb begin
    xf_core4_t core[Lines][Halves];
    for (int line = 0; line < Lines; line++) begin
      for (int h = 0; h < Halves; h++) begin
        core[line][h] = xf_core_fwd(s1_res[BlockW*line+4*h+:4]);
      end
    end
    for (int freq = 0; freq < Groups; freq++) begin
      for (int h = 0; h < Halves; h++) begin
        coef_now[xf_index(freq, 0, h)] = xf_haar_sum(core[0][h][freq], core[1][h][freq]);
        coef_now[xf_index(freq, 1, h)] = xf_haar_diff(core[0][h][freq], core[1][h][freq]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else if (flow) begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (flow && s1_valid) begin
      s2_ctl  <= s1_ctl;
      s2_src  <= s1_src;
      s2_pred <= s1_pred;
      s2_coef <= coef_now;
    end
  end

  // ===========================================================================
  // Stage 3: quantizer product
  // ===========================================================================

  logic                        s3_valid;
  ctl_t                        s3_ctl;
  comp_smp_t                   s3_src;
  sch_smp_t  [     Halves-1:0] s3_pred;
  xf_qprod_t [BlockPixels-1:0] s3_product;
  logic      [BlockPixels-1:0] s3_negative;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else if (flow) begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (flow && s2_valid) begin
      s3_ctl  <= s2_ctl;
      s3_src  <= s2_src;
      s3_pred <= s2_pred;
      for (int i = 0; i < BlockPixels; i++) begin
        s3_product[i]  <= xf_quant_mul(s2_coef[i], i / 4);
        s3_negative[i] <= s2_coef[i] < 0;
      end
    end
  end

  // ===========================================================================
  // Stage 4: quantizer rounding
  // ===========================================================================

  logic                         s4_valid;
  ctl_t                         s4_ctl;
  comp_smp_t                    s4_src;
  sch_smp_t   [     Halves-1:0] s4_pred;
  sch_level_t [BlockPixels-1:0] s4_level;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else if (flow) begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (flow && s3_valid) begin
      s4_ctl  <= s3_ctl;
      s4_src  <= s3_src;
      s4_pred <= s3_pred;
      for (int i = 0; i < BlockPixels; i++) begin
        s4_level[i] <= xf_quant_round(s3_product[i], s3_negative[i], s3_ctl.shift);
      end
    end
  end

  // ===========================================================================
  // Stage 5: dequantizer product, Haar step and code lengths
  // ===========================================================================

  logic                                       s5_valid;
  ctl_t                                       s5_ctl;
  comp_smp_t                                  s5_src;
  sch_smp_t   [     Halves-1:0]               s5_pred;
  xf_ihaar4_t [     Halves-1:0][   Lines-1:0] s5_lifted;
  comp_val_t                                  s5_mapped;
  logic       [BlockPixels-1:0][CodeLenW-1:0] s5_code_len;

  logic       [     Groups-1:0][      KW-1:0] k_now;
  comp_val_t                                  mapped_now;

  always_comb begin
    sch_kctx_t slot_k;
    slot_k = slot_info(s4_ctl.slot).k;
    k_now  = slot_k[0];
    for (int comp = 1; comp < Comps; comp++) begin
      if (s4_ctl.comp == CompW'(comp)) begin
        k_now = slot_k[comp];
      end
    end
    for (int i = 0; i < BlockPixels; i++) begin
      mapped_now[i] = map_signed(s4_level[i]);
    end
  end

  // The Haar step is taken on the levels, ahead of the product, because the
  // sum and the difference of a group share their factor and shift. The
  // result is exact, and the wide adders leave the inverse core stage.
  xf_ihaar4_t [Halves-1:0][Lines-1:0] lifted_now;

  always_comb begin
    for (int h = 0; h < Halves; h++) begin
      for (int line = 0; line < Lines; line++) begin
        for (int freq = 0; freq < Groups; freq++) begin
          logic signed [LevelW:0] pair;
          sch_level_t             level_sum;
          sch_level_t             level_diff;
          level_sum = s4_level[xf_index(freq, 0, h)];
          level_diff = s4_level[xf_index(freq, 1, h)];
          pair = (line == 1) ? (LevelW + 1)'(level_sum) - (LevelW + 1)'(level_diff) :
              (LevelW + 1)'(level_sum) + (LevelW + 1)'(level_diff);
          lifted_now[h][line][freq] = (InvHaarW'(pair) * $signed({1'b0, xf_mf(freq)})) <<<
              s4_ctl.shift;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else if (flow) begin
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (flow && s4_valid) begin
      s5_ctl    <= s4_ctl;
      s5_src    <= s4_src;
      s5_pred   <= s4_pred;
      s5_mapped <= mapped_now;
      s5_lifted <= lifted_now;
      for (int i = 0; i < BlockPixels; i++) begin
        s5_code_len[i] <= CodeLenW'(gr_length(mapped_now[i], k_now[i/4], s4_ctl.depth10));
      end
    end
  end

  // ===========================================================================
  // Stage 6: inverse core transform and group lengths
  // ===========================================================================

  logic                         s6_valid;
  ctl_t                         s6_ctl;
  comp_smp_t                    s6_src;
  sch_smp_t   [     Halves-1:0] s6_pred;
  xf_icore_t  [BlockPixels-1:0] s6_inverse;
  comp_val_t                    s6_mapped;
  group_len_t                   s6_group_len;

  xf_icore_t  [BlockPixels-1:0] inverse_now;
  group_len_t                   group_len_now;

  always_comb begin
    for (int h = 0; h < Halves; h++) begin
      for (int line = 0; line < Lines; line++) begin
        xf_icore4_t rows;
        rows = xf_core_inv(s5_lifted[h][line]);
        for (int j = 0; j < 4; j++) begin
          inverse_now[BlockW*line+4*h+j] = rows[j];
        end
      end
    end
    for (int g = 0; g < Groups; g++) begin
      group_len_now[g] = GroupLenW'(s5_code_len[4*g]) + GroupLenW'(s5_code_len[4*g+1]) +
          GroupLenW'(s5_code_len[4*g+2]) + GroupLenW'(s5_code_len[4*g+3]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s6_valid <= 1'b0;
    end else if (flow) begin
      s6_valid <= s5_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (flow && s5_valid) begin
      s6_ctl       <= s5_ctl;
      s6_src       <= s5_src;
      s6_pred      <= s5_pred;
      s6_inverse   <= inverse_now;
      s6_mapped    <= s5_mapped;
      s6_group_len <= group_len_now;
    end
  end

  // ===========================================================================
  // Stage 7: reconstruction and errors
  // ===========================================================================

  typedef logic signed [ErrW-1:0] err_t;

  logic                         s7_valid;
  ctl_t                         s7_ctl;
  comp_smp_t                    s7_recon;
  err_t       [BlockPixels-1:0] s7_error;
  comp_val_t                    s7_mapped;
  group_len_t                   s7_group_len;
  logic       [   CompLenW-1:0] s7_comp_len;

  comp_smp_t                    recon_now;

  always_comb begin
    for (int i = 0; i < BlockPixels; i++) begin
      recon_now[i] =
          xf_recon(s6_inverse[i], s6_pred[(i%BlockW)/4], int'(s6_ctl.comp), s6_ctl.depth10);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s7_valid <= 1'b0;
    end else if (flow) begin
      s7_valid <= s6_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (flow && s6_valid) begin
      s7_ctl <= s6_ctl;
      s7_recon <= recon_now;
      s7_mapped <= s6_mapped;
      s7_group_len <= s6_group_len;
      s7_comp_len  <= CompLenW'(s6_group_len[0]) + CompLenW'(s6_group_len[1]) +
          CompLenW'(s6_group_len[2]) + CompLenW'(s6_group_len[3]);
      for (int i = 0; i < BlockPixels; i++) begin
        s7_error[i] <= ErrW'(s6_src[i] - recon_now[i]);
      end
    end
  end

  // ===========================================================================
  // Stage 8: squared errors
  // ===========================================================================

  logic                                      s8_valid;
  ctl_t                                      s8_ctl;
  comp_smp_t                                 s8_recon;
  logic       [BlockPixels-1:0][SquareW-1:0] s8_square;
  comp_val_t                                 s8_mapped;
  group_len_t                                s8_group_len;
  logic       [   CompLenW-1:0]              s8_comp_len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s8_valid <= 1'b0;
    end else if (flow) begin
      s8_valid <= s7_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (flow && s7_valid) begin
      s8_ctl       <= s7_ctl;
      s8_recon     <= s7_recon;
      s8_mapped    <= s7_mapped;
      s8_group_len <= s7_group_len;
      s8_comp_len  <= s7_comp_len;
      for (int i = 0; i < BlockPixels; i++) begin
        logic [ErrW-2:0] magnitude;
        magnitude = s7_error[i] < 0 ? (ErrW - 1)'(-s7_error[i]) : (ErrW - 1)'(s7_error[i]);
        s8_square[i] <= SquareW'(magnitude) * SquareW'(magnitude);
      end
    end
  end

  // ===========================================================================
  // Stage 9: distortion tree, first level
  // ===========================================================================

  logic                                    s9_valid;
  // Depth and shift are spent by stage 7.
  /* verilator lint_off UNUSEDSIGNAL */
  ctl_t                                    s9_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  comp_smp_t                               s9_recon;
  logic       [         3:0][QuarterW-1:0] s9_quarter;
  comp_val_t                               s9_mapped;
  group_len_t                              s9_group_len;
  logic       [CompLenW-1:0]               s9_comp_len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s9_valid <= 1'b0;
    end else if (flow) begin
      s9_valid <= s8_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (flow && s8_valid) begin
      s9_ctl       <= s8_ctl;
      s9_recon     <= s8_recon;
      s9_mapped    <= s8_mapped;
      s9_group_len <= s8_group_len;
      s9_comp_len  <= s8_comp_len;
      for (int q = 0; q < 4; q++) begin
        s9_quarter[q] <= QuarterW'(s8_square[4*q]) + QuarterW'(s8_square[4*q+1]) +
            QuarterW'(s8_square[4*q+2]) + QuarterW'(s8_square[4*q+3]);
      end
    end
  end

  // ===========================================================================
  // Candidate register
  // ===========================================================================

  // Components land one a clock. Distortion and cost accumulate from Y, and
  // the candidate turns valid with Cg.
  logic      [CompDistW-1:0]         comp_dist;
  logic      [WeightedW-1:0]         weighted;
  logic                              last_comp;
  info_t                             out_info;
  logic      [   Groups-1:0][KW-1:0] out_k;

  sch_tag_t                          out_tag;
  logic      [      QpW-1:0]         out_qp;
  logic      [    DistW-1:0]         out_dist;
  logic      [    CostW-1:0]         out_cost;
  sch_code_t                         out_code;
  sch_blk_t                          out_recon;

  always_comb begin
    comp_dist = CompDistW'(s9_quarter[0]) + CompDistW'(s9_quarter[1]) +
        CompDistW'(s9_quarter[2]) + CompDistW'(s9_quarter[3]);
    case (s9_ctl.comp)
      CompW'(0): weighted = WeightedW'(comp_dist) * WeightedW'(DistWeightY);
      CompW'(1): weighted = WeightedW'(comp_dist) * WeightedW'(DistWeightCo);
      default:   weighted = WeightedW'(comp_dist) * WeightedW'(DistWeightCg);
    endcase
    last_comp = s9_ctl.comp == CompW'(Comps - 1);
    out_info = slot_info(s9_ctl.slot);
    out_k = out_info.k[0];
    for (int comp = 1; comp < Comps; comp++) begin
      if (s9_ctl.comp == CompW'(comp)) begin
        out_k = out_info.k[comp];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (flow && s9_valid && last_comp) begin
      out_valid <= 1'b1;
    end else if (hold_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (flow && s9_valid) begin
      if (s9_ctl.comp == '0) begin
        out_dist         <= DistW'(weighted);
        out_cost         <= CostW'(HeaderBits) + CostW'(s9_comp_len);
        out_code         <= '0;
        out_code.mode    <= ModeXform;
        out_code.hdr_len <= HdrLenW'(HeaderBits);
      end else begin
        out_dist <= out_dist + DistW'(weighted);
        out_cost <= out_cost + CostW'(s9_comp_len);
      end
      out_code.comp[s9_ctl.comp].val <= s9_mapped;
      out_code.comp[s9_ctl.comp].k   <= out_k;
      out_code.comp[s9_ctl.comp].len <= s9_group_len;
      for (int i = 0; i < BlockPixels; i++) begin
        out_recon[i] <= set_comp(out_recon[i], int'(s9_ctl.comp), s9_recon[i]);
      end
      if (last_comp) begin
        out_tag <= out_info.tag;
        out_qp  <= out_info.qp;
      end
    end
  end

  assign cand.tag        = out_tag;
  assign cand.qp         = out_qp;
  assign cand.offered    = 1'b1;
  assign cand.distortion = out_dist;
  assign cand.cost       = out_cost;

  // Code and reconstruction wait in the hold until the decision retires them.
  // The stages stop only while a component waits in stage 9 for the output
  // register, so a candidate that waits there for the retire of the block
  // before costs no clock while the rest slot passes.
  sch_cand_hold #(
      .WIDTH ($bits(sch_code_t) + $bits(sch_blk_t)),
      .DEPTH (1),
      .SCORES(1)
  ) u_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (out_valid),
      .in_ready   (hold_ready),
      .in_data    ({out_code, out_recon}),
      .score_valid(cand.valid),
      .score_ready(cand.ready),
      .out_data   ({cand.code, cand.recon}),
      .retire     (cand.retire)
  );

  assign out_ready = hold_ready || !s9_valid;

endmodule
