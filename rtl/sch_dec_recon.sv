// =============================================================================
// sch_dec_recon.sv : block reconstruction from parsed codes
// =============================================================================

module sch_dec_recon
  import sch_pkg::*;
  import sch_pred_pkg::*;
  import sch_dec_recon_pkg::*;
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

  logic depth10;

  assign depth10 = SCH_HAS_10BIT && cfg.fmt.depth10;

  // ===========================================================================
  // Input stage
  // ===========================================================================

  // A block waits here until the window holds the row above around it.
  logic                   take;
  logic                   frame_start;
  logic                   in_valid;
  rc_in_t                 in_blk;
  logic   [BlockColW-1:0] in_col;
  logic                   aligned;
  logic                   leave;
  logic                   pre_valid;

  assign take        = blk.valid && blk.ready;
  assign frame_start = take && blk.tag.slice == '0 && blk.tag.n == '0;
  assign in_col      = in_blk.tag.slice_x0 + in_blk.tag.col;
  assign leave       = aligned && !pre_valid;
  assign blk.ready   = rst_n && (!in_valid || leave);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else if (take) begin
      in_valid <= 1'b1;
    end else if (leave) begin
      in_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      in_blk.tag    <= blk.tag;
      in_blk.qp     <= blk.qp;
      in_blk.mode   <= blk.code.mode;
      in_blk.two    <= blk.code.two;
      in_blk.map    <= blk.code.map;
      in_blk.offset <= blk.code.offset;
      for (int comp = 0; comp < 3; comp++) begin
        in_blk.shift[comp] <= shift_of(comp, blk.qp);
        for (int i = 0; i < BlockPixels; i++) begin
          in_blk.level[comp][i] <= rc_unmap({blk.high[comp][i], blk.code.comp[comp].val[i]});
        end
      end
      in_blk.fmt.depth10 <= depth10;
      in_blk.fmt.rate    <= 2'(rate_index(depth10, cfg.fmt.bpp));
      in_blk.fmt.cols    <= BlockColW'(cfg.fmt.frame_w >> 3);
    end
  end

  // ===========================================================================
  // Line pair above
  // ===========================================================================

  sch_window_t                 window;
  logic                        out_load;
  rc_info_t                    done_info;
  sch_blk_t                    done_pix;
  logic        [BlockColW-1:0] out_col;
  logic                        out_first;

  // The column is taken with the load, and the lines are written from the
  // output register in the two clocks after it.
  assign out_col   = done_info.tag.slice_x0 + done_info.tag.col;
  assign out_first = done_info.tag.slice == '0 && done_info.tag.n == '0;

  sch_dec_recon_above u_above (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_start     (frame_start),
      .frame_cols      (BlockColW'(cfg.fmt.frame_w >> 3)),
      .frame_rows      (BlockRowW'(cfg.fmt.frame_h >> 1)),
      .in_valid        (in_valid),
      .in_col          (in_col),
      .in_cols         (in_blk.fmt.cols),
      .aligned         (aligned),
      .leave           (leave),
      .leave_row_end   (in_col == in_blk.fmt.cols - 1'b1),
      .leave_frame_last(in_blk.tag.frame_last),
      .window          (window),
      .out_load        (out_load),
      .out_col         (out_col),
      .out_first       (out_first),
      .out_pix         (pix.pix)
  );

  // ===========================================================================
  // Block-wide stage
  // ===========================================================================

  rc_pre_t pre_next;
  rc_pre_t pre;
  logic    pre_take;

  sch_dec_recon_prep #(
      .SCH_HAS_BP(SCH_HAS_BP)
  ) u_prep (
      .blk   (in_blk),
      .window(window),
      .pre   (pre_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pre_valid <= 1'b0;
    end else if (leave) begin
      pre_valid <= 1'b1;
    end else if (pre_take) begin
      pre_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (leave) pre <= pre_next;
  end

  // ===========================================================================
  // Wavefront
  // ===========================================================================

  sch_dec_recon_wave u_wave (
      .clk      (clk),
      .rst_n    (rst_n),
      .pre_valid(pre_valid),
      .pre      (pre),
      .pre_take (pre_take),
      .out_ready(!pix.valid || pix.ready),
      .done     (out_load),
      .done_info(done_info),
      .done_pix (done_pix)
  );

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pix.valid          <= 1'b0;
      rec.valid          <= 1'b0;
      ctl.bp_unsupported <= 1'b0;
    end else begin
      if (out_load) begin
        pix.valid <= 1'b1;
      end else if (pix.ready) begin
        pix.valid <= 1'b0;
      end
      rec.valid          <= out_load;
      ctl.bp_unsupported <= out_load && done_info.bp_refused;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      pix.tag  <= done_info.tag;
      pix.pix  <= done_pix;
      rec.mode <= done_info.mode;
      rec.qp   <= done_info.qp;
    end
  end

  // The record pulse reads the block from the output register, which holds it
  // until the next load.
  assign rec.tag = pix.tag;
  assign rec.pix = pix.pix;

  /* verilator lint_off UNUSEDSIGNAL */
  // the cost drives rate control in the parser only
  logic [CostW-1:0] unused_cost;
  assign unused_cost = blk.cost;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
