// =============================================================================
// sch_dec_recon.sv : block reconstruction from parsed codes
// =============================================================================

module sch_dec_recon
  import sch_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter bit SCH_HAS_BP    = 1'b1
) (
    input logic             clk,
    input logic             rst_n,
          sch_dblk_if.dst   blk,
          sch_cfg_if.dst    cfg,
          sch_ctl_if.drecon ctl,
          sch_pix_if.src    pix,
          sch_rec_if.src    rec
);

  localparam int ShiftW = 4;

  logic        depth10;
  int unsigned rate;

  assign depth10 = SCH_HAS_10BIT && cfg.fmt.depth10;
  assign rate    = rate_index(depth10, cfg.fmt.bpp);

  // ===========================================================================
  // Sample rebuild
  // ===========================================================================

  function automatic logic [CW-1:0] midpoint_sample(logic [CW-1:0] code, int comp,
                                                    int unsigned rate_sel, logic wide);
    logic [ShiftW-1:0] shift;
    logic [    CW-1:0] kept;
    shift = ShiftW'(comp_width(comp, wide) - mid_bits(comp, rate_sel));
    kept  = code << shift;
    return kept | (CW'(1) << (shift - 1'b1));
  endfunction

  // A chroma colour of unsigned zero lies one below the range; only corrupted
  // data carries it, and it is clamped like every other reconstruction.
  function automatic logic [CW-1:0] color_sample(logic [CW-1:0] value, int comp);
    logic [CW-1:0] sample;
    sample = value;
    if (comp != 0 && sample == '0) sample = CW'(1);
    return sample;
  endfunction

  sch_blk_t block_pix;
  logic     bp_refused;

  assign bp_refused = !SCH_HAS_BP && blk.code.mode == ModeBp;

  always_comb begin
    for (int i = 0; i < BlockPixels; i++) begin
      block_pix[i] = ycc_midpoint(depth10);
      if (blk.code.mode == ModeMid) begin
        for (int comp = 0; comp < 3; comp++) begin
          block_pix[i] = from_unsigned(
            block_pix[i],
            comp,
            midpoint_sample(
              blk.code.comp[comp].val[i][CW-1:0], comp, rate, depth10
            ),
            depth10
          );
        end
      end else if (blk.code.mode == ModeTwo) begin
        for (int comp = 0; comp < 3; comp++) begin
          block_pix[i] = from_unsigned(
            block_pix[i],
            comp,
            color_sample(
              blk.code.comp[comp].val[(blk.code.two&&blk.code.map[i])?1 : 0][CW-1:0], comp
            ),
            depth10
          );
        end
      end
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic           take;
  logic [QpW-1:0] block_qp;

  assign take      = blk.valid && blk.ready;
  assign blk.ready = rst_n && (!pix.valid || pix.ready);

  always_comb begin
    case (blk.code.mode)
      ModeMid: block_qp = qp_max(depth10);
      ModeTwo: block_qp = '0;
      default: block_qp = blk.qp;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pix.valid          <= 1'b0;
      rec.valid          <= 1'b0;
      ctl.bp_unsupported <= 1'b0;
    end else begin
      if (take) begin
        pix.valid <= 1'b1;
      end else if (pix.ready) begin
        pix.valid <= 1'b0;
      end
      rec.valid          <= take;
      ctl.bp_unsupported <= take && bp_refused;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      pix.tag  <= blk.tag;
      pix.pix  <= block_pix;
      rec.tag  <= blk.tag;
      rec.mode <= blk.code.mode;
      rec.qp   <= block_qp;
      rec.pix  <= block_pix;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // the cost is carried for rate control, which is not built yet
  logic [CostW-1:0] unused_cost;
  assign unused_cost = blk.cost;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
