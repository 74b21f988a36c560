// =============================================================================
// sch_regs_cfg.sv : derived format values and configuration legality
// =============================================================================

module sch_regs_cfg
  import sch_pkg::*;
  import sch_regs_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     recompute,
    // current registers
    input  logic     [     DimW-1:0] frame_w,
    input  logic     [     DimW-1:0] frame_h,
    input  logic     [     DimW-1:0] slice_w,
    input  logic     [     DimW-1:0] slice_h,
    input  logic                     depth10,
    input  logic     [          3:0] bpp,
    input  logic     [      QpW-1:0] qp_init,
    input  sch_win_t                 win,
    // derived values
    output logic     [SliceColW-1:0] spr,
    output logic     [     DimW-1:0] last_w,
    output logic     [  BudgetW-1:0] budget,
    output logic     [ BeatOffW-1:0] slice_beats,
    output logic     [          7:0] reserve_f,
    output logic     [          9:0] reserve_t,
    output logic                     settled,
    output logic                     legal
);

  localparam int SETTLE_CLOCKS = 8;
  localparam int SETTLE_W = $clog2(SETTLE_CLOCKS + 1);
  localparam int PRODUCT_W = DimW + SliceColW;
  localparam int AREA_W = 2 * DimW;
  localparam int BLOCKS_W = (DimW - 3) + (DimW - 1);
  localparam int DIVIDE_STEPS_PER_CLOCK = 3;
  localparam int DIVIDE_CLOCKS = DimW / DIVIDE_STEPS_PER_CLOCK;
  localparam int DIVIDE_COUNT_W = $clog2(DIVIDE_CLOCKS + 1);
  localparam int MinWidth = 64;

  // ===========================================================================
  // Settling
  // ===========================================================================

  // Every stage below runs each clock on the registers as they stand. The
  // results are taken only after a full settling time without a write, so
  // the stages need no valid bits of their own.
  logic [SETTLE_W-1:0] settle_count;
  logic                settle_start;
  logic                settle_take;

  assign settle_start = settle_count == SETTLE_W'(SETTLE_CLOCKS);
  assign settle_take = settle_count == SETTLE_W'(1);
  assign settled = settle_count == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_count <= '0;
    end else if (recompute) begin
      settle_count <= SETTLE_W'(SETTLE_CLOCKS);
    end else if (!settled) begin
      settle_count <= settle_count - 1'b1;
    end
  end

  // ===========================================================================
  // Slices per row by parallel compare
  // ===========================================================================

  logic [MaxSlicesPerRow:1] short_of_frame;
  logic [MaxSlicesPerRow:0] spr_edge;
  logic [    SliceColW-1:0] spr_next;
  logic [         DimW-1:0] covered_next;
  logic [    SliceColW-1:0] spr_q;
  logic [         DimW-1:0] covered_q;

  always_ff @(posedge clk) begin
    for (int count = 1; count <= MaxSlicesPerRow; count++) begin
      short_of_frame[count] <= PRODUCT_W'(slice_w) * PRODUCT_W'(count) < PRODUCT_W'(frame_w);
    end
  end

  // SPR is the first count whose multiple reaches the frame width. The width
  // covered by the slices before the last one is that count minus one times
  // SLICE_W.
  always_comb begin
    spr_edge = '0;
    spr_next = '0;
    covered_next = '0;
    for (int count = 1; count <= MaxSlicesPerRow; count++) begin
      spr_edge[count] = !short_of_frame[count] && (count == 1 || short_of_frame[count-1]);
      if (spr_edge[count]) begin
        spr_next     = spr_next | SliceColW'(count);
        covered_next = covered_next | DimW'(slice_w * DimW'(count - 1));
      end
    end
    if (short_of_frame[MaxSlicesPerRow]) begin
      spr_next = '1;
    end
  end

  always_ff @(posedge clk) begin
    spr_q     <= spr_next;
    covered_q <= covered_next;
  end

  // ===========================================================================
  // Budget
  // ===========================================================================

  logic [  AREA_W-1:0] area_q;
  logic [  AREA_W+3:0] bits_q;
  logic [BLOCKS_W-1:0] blocks_q;

  always_ff @(posedge clk) begin
    area_q   <= AREA_W'(slice_w) * AREA_W'(slice_h);
    blocks_q <= BLOCKS_W'(slice_w[DimW-1:3]) * BLOCKS_W'(slice_h[DimW-1:1]);
    bits_q   <= (AREA_W + 4)'(area_q) * (AREA_W + 4)'(bpp);
  end

  // ===========================================================================
  // FRAME_H by SLICE_H, restoring division
  // ===========================================================================

  logic [DIVIDE_COUNT_W-1:0] divide_left;
  logic [            DimW:0] remainder_q;
  logic [          DimW-1:0] quotient_q;
  logic [            DimW:0] remainder_next;
  logic [          DimW-1:0] quotient_next;
  logic [            DimW:0] trial;

  always_comb begin
    remainder_next = remainder_q;
    quotient_next  = quotient_q;
    for (int step = 0; step < DIVIDE_STEPS_PER_CLOCK; step++) begin
      remainder_next = {remainder_next[DimW-1:0], quotient_next[DimW-1]};
      quotient_next  = {quotient_next[DimW-2:0], 1'b0};
      trial          = remainder_next - {1'b0, slice_h};
      if (!trial[DimW]) begin
        remainder_next   = trial;
        quotient_next[0] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      divide_left <= '0;
    end else if (settle_start) begin
      divide_left <= DIVIDE_COUNT_W'(DIVIDE_CLOCKS);
    end else if (divide_left != '0) begin
      divide_left <= divide_left - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (settle_start) begin
      remainder_q <= '0;
      quotient_q  <= frame_h;
    end else if (divide_left != '0) begin
      remainder_q <= remainder_next;
      quotient_q  <= quotient_next;
    end
  end

  // ===========================================================================
  // Legality
  // ===========================================================================

  logic [1:0] rate;
  logic       frame_w_ok;
  logic       slice_w_ok;
  logic       slice_fits;
  logic       rate_ok;
  logic       slice_h_ok;
  logic       frame_h_ok;
  logic       qp_ok;
  logic       window_ok;
  logic       legal_next;

  function automatic logic width_ok(input logic [DimW-1:0] width);
    return width[2:0] == '0 && width >= DimW'(MinWidth) && width <= DimW'(MaxFrameW);
  endfunction

  assign rate = 2'(rate_index(depth10, bpp));
  assign frame_w_ok = width_ok(frame_w);
  assign slice_w_ok = width_ok(slice_w);
  assign slice_fits = slice_w <= frame_w;
  assign rate_ok = depth10 ? SCH_HAS_10BIT && bpp == 4'd10 : bpp == 4'd6 || bpp == 4'd8;
  assign slice_h_ok = !slice_h[0] && blocks_q >= BLOCKS_W'(min_slice_blocks(rate));
  assign frame_h_ok = !frame_h[0] && frame_h >= DimW'(2) && frame_h <= DimW'(MaxFrameH)
      && remainder_q == '0;
  assign qp_ok = qp_init <= qp_max(depth10);
  assign window_ok = !win.partial || (win.win_col0 <= win.win_col1 && win.win_col1 < spr_q
      && win.win_row0 <= win.win_row1 && DimW'(win.win_row1) < quotient_q);
  assign legal_next = frame_w_ok && slice_w_ok && slice_fits && rate_ok && slice_h_ok
      && frame_h_ok && qp_ok && window_ok;

  // ===========================================================================
  // Results
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spr         <= SliceColW'(ResetSpr);
      last_w      <= DimW'(ResetLastW);
      budget      <= BudgetW'(ResetBudget);
      slice_beats <= BeatOffW'(ResetSliceBeats);
      reserve_f   <= 8'(reserve_forced(rate_index(ResetFormat[0], ResetFormat[7:4])));
      reserve_t   <= 10'(reserve_tail(ResetFormat[0]));
      legal       <= 1'b1;
    end else if (settle_take) begin
      spr         <= spr_q;
      last_w      <= frame_w - covered_q;
      budget      <= BudgetW'(bits_q);
      slice_beats <= BeatOffW'((bits_q + (AREA_W + 4)'(127)) >> 7);
      reserve_f   <= 8'(reserve_forced(rate));
      reserve_t   <= 10'(reserve_tail(depth10));
      legal       <= legal_next;
    end
  end

endmodule
