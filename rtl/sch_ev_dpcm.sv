// =============================================================================
// sch_ev_dpcm.sv : in-loop DPCM candidate under two left hypotheses
// =============================================================================

module sch_ev_dpcm
  import sch_pkg::*;
  import sch_pred_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter int QUEUE_DEPTH   = 4
) (
    input logic            clk,
    input logic            rst_n,
          sch_nbr_if.dst   nbr,
          sch_cfg_if.dst   cfg,
          sch_loop_if.dpcm loop
);

  // Hypothesis 0 (A) takes the DPCM reconstruction of the block to the left,
  // hypothesis 1 (B) its best non-DPCM candidate.
  localparam int Hyps = 2;
  localparam int HypA = 0;
  localparam int HypB = 1;
  localparam int Comps = 3;
  localparam int Stages = 6;
  localparam int HeaderBits = 2;
  localparam int SquareW = 2 * SmpW;

  // A residual lies within twice the range of a component, so it fits one bit
  // less than a sample, and its mapped level fits two bits less than a value.
  localparam int ErrW = SmpW - 1;
  localparam int MapW = ValW - 2;

  typedef logic signed [ErrW-1:0] err_t;
  typedef logic [MapW-1:0] map_t;

  typedef struct packed {
    sch_tag_t       tag;
    sch_blk_t       pix;
    logic [QpW-1:0] qp;
    logic [2:0]     pred;
    logic           above_valid;
    sch_kctx_t      k;
    sch_ycc_t [8:0] p1;
  } entry_t;

  function automatic sch_ycc_t pixel_of(sch_smp_t y, sch_smp_t co, sch_smp_t cg);
    return set_comp(set_comp(set_comp('0, 0, y), 1, co), 2, cg);
  endfunction

  function automatic logic [DistW-1:0] weighted_square(sch_smp_t error, int comp);
    logic [SquareW-1:0] square;
    square = SquareW'($signed(error) * $signed(error));
    case (comp)
      0:       return DistW'(square) * DistW'(DistWeightY);
      1:       return DistW'(square) * DistW'(DistWeightCo);
      default: return DistW'(square) * DistW'(DistWeightCg);
    endcase
  endfunction

  logic depth10;
  assign depth10 = SCH_HAS_10BIT && cfg.fmt.depth10;

  // ===========================================================================
  // Block queue
  // ===========================================================================

  // Blocks wait here while the other evaluators work on them, because the
  // loop starts a block only once all its other candidates are in.
  entry_t entry_in;
  entry_t head;
  logic   queue_valid;

  always_comb begin
    entry_in.tag  = nbr.tag;
    entry_in.pix  = nbr.pix;
    entry_in.qp   = nbr.qp;
    entry_in.pred = nbr.pred;
    entry_in.above_valid = nbr.above_valid;
    entry_in.k    = nbr.k;
    for (int index = 0; index < 9; index++) begin
      entry_in.p1[index] = nbr.above[1][NbrWinLeft-1+index];
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  sch_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (nbr.valid),
      .in_ready (nbr.ready),
      .in_data  (entry_in),
      .out_valid(queue_valid),
      .out_ready(loop.launch),
      .out_data (head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign loop.held = queue_valid;
  assign loop.tag  = head.tag;

  // ===========================================================================
  // Offsets
  // ===========================================================================

  logic [Stages-1:0] at;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      at <= '0;
    end else begin
      at <= {at[Stages-2:0], loop.launch};
    end
  end

  // ===========================================================================
  // Working copy of the block
  // ===========================================================================

  // Line 1 runs one clock behind line 0. Its sources stay in place, because
  // the next block loads them no earlier than the clock that reads the last
  // two columns, but its controls move to their own registers.
  sch_ycc_t  [       7:0] line0_src;
  sch_ycc_t  [       7:0] line0_next_src;
  sch_ycc_t  [       8:0] line0_p1;
  logic      [       2:0] line0_pred;
  logic      [ShiftW-1:0] line0_shift     [Comps];
  sch_kctx_t              line0_k;
  logic                   line0_seg_first;
  logic                   line0_row0;

  logic      [       2:0] line1_pred;
  logic      [ShiftW-1:0] line1_shift     [Comps];
  logic                   line1_seg_first;

  always_ff @(posedge clk) begin
    if (loop.launch) begin
      line0_src       <= head.pix[7:0];
      line0_next_src  <= head.pix[15:8];
      line0_p1        <= head.p1;
      line0_pred      <= head.pred;
      line0_k         <= head.k;
      line0_seg_first <= head.tag.seg_first;
      line0_row0      <= !head.above_valid;
      for (int comp = 0; comp < Comps; comp++) begin
        line0_shift[comp] <= shift_of(comp, head.qp);
      end
    end
    if (at[0]) begin
      line1_pred      <= line0_pred;
      line1_shift     <= line0_shift;
      line1_seg_first <= line0_seg_first;
    end
  end

  // ===========================================================================
  // Step operands
  // ===========================================================================

  // The sources and upper neighbours of each step are picked a clock ahead,
  // so that the step starts from registers. In block row 0 every upper
  // neighbour is the midpoint, which also gives the substitutes c = b.
  sch_ycc_t [1:0] next0_src;
  sch_ycc_t [2:0] next0_p1;
  sch_ycc_t [1:0] next1_src;
  logic     [1:0] ahead0;
  logic     [1:0] ahead1;

  assign ahead0 = at[1] ? 2'd2 : at[2] ? 2'd3 : 2'd1;
  assign ahead1 = at[2] ? 2'd2 : at[3] ? 2'd3 : 2'd1;

  always_ff @(posedge clk) begin
    if (loop.launch) begin
      next0_src <= head.pix[1:0];
      for (int index = 0; index < 3; index++) begin
        next0_p1[index] <= head.above_valid ? head.p1[index] : ycc_midpoint(depth10);
      end
    end else if (|at[2:0]) begin
      next0_src <= {line0_src[2*ahead0+1], line0_src[2*ahead0]};
      for (int index = 0; index < 3; index++) begin
        next0_p1[index] <= line0_row0 ? ycc_midpoint(depth10) : line0_p1[2*ahead0+index];
      end
    end
    if (at[0]) begin
      next1_src <= line0_next_src[1:0];
    end else if (|at[3:1]) begin
      next1_src <= {line0_next_src[2*ahead1+1], line0_next_src[2*ahead1]};
    end
  end

  // ===========================================================================
  // Step registers
  // ===========================================================================

  // Step state is decoded from the offsets a clock early, because the
  // offset bits load every measuring register and are too slow to select
  // the first step's left neighbour.
  logic       line0_active;
  logic [1:0] line0_step;
  logic       line1_active;
  logic [1:0] line1_step;
  logic       measure0;
  logic       measure1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line0_active <= 1'b0;
      line0_step   <= '0;
      line1_active <= 1'b0;
      line1_step   <= '0;
      measure0     <= 1'b0;
      measure1     <= 1'b0;
    end else begin
      line0_active <= loop.launch || |at[2:0];
      line0_step   <= at[0] ? 2'd1 : at[1] ? 2'd2 : at[2] ? 2'd3 : 2'd0;
      line1_active <= |at[3:0];
      line1_step   <= at[1] ? 2'd1 : at[2] ? 2'd2 : at[3] ? 2'd3 : 2'd0;
      measure0     <= line0_active;
      measure1     <= line1_active;
    end
  end

  // First step and segment start flags, one copy per hypothesis and
  // component. The attribute stops synthesis from joining the copies back
  // into one register.
  logic line0_first  [Hyps][Comps];
  logic line1_first  [Hyps][Comps];
  logic line0_restart[Hyps][Comps];
  logic line1_restart[Hyps][Comps];

  (* keep *)
  always_ff @(posedge clk) begin
    for (int hyp = 0; hyp < Hyps; hyp++) begin
      for (int comp = 0; comp < Comps; comp++) begin
        if (!rst_n) begin
          line0_first[hyp][comp] <= 1'b1;
          line1_first[hyp][comp] <= 1'b1;
        end else begin
          line0_first[hyp][comp] <= !(at[0] || at[1] || at[2]);
          line1_first[hyp][comp] <= !(at[1] || at[2] || at[3]);
        end
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    for (int hyp = 0; hyp < Hyps; hyp++) begin
      for (int comp = 0; comp < Comps; comp++) begin
        if (loop.launch) begin
          line0_restart[hyp][comp] <= head.tag.seg_first;
        end
        if (at[0]) begin
          line1_restart[hyp][comp] <= line0_restart[hyp][comp];
        end
      end
    end
  end

  // Two columns per line and clock. The upper left sample is held in pixel
  // form, because a clamped sample needs no more bits than its component. The
  // step results stay at full width, because a sign bit copied into the top
  // bits would add load to the left-neighbour select of the loop.
  sch_ycc_t               step0_corner    [ Hyps];
  sch_smp_t               step0_rec       [ Hyps] [Comps] [2];
  err_t                   step0_error     [ Hyps] [Comps] [2];
  sch_smp_t               step0_upleft    [ Hyps] [Comps];
  sch_smp_t               step0_src       [Comps] [    2];
  logic      [       1:0] step0_index;
  logic      [    KW-1:0] step0_k         [Comps];
  logic      [ShiftW-1:0] step0_shift     [Comps];
  logic                   step0_seg_first;

  sch_smp_t               step1_rec       [ Hyps] [Comps] [2];
  err_t                   step1_error     [ Hyps] [Comps] [2];
  sch_smp_t               step1_src       [Comps] [    2];
  logic      [       1:0] step1_index;
  logic      [    KW-1:0] step1_k         [Comps];
  logic      [ShiftW-1:0] step1_shift     [Comps];
  logic                   step1_seg_first;
  logic      [       2:0] step1_pred;
  sch_kctx_t              step1_kctx;

  always_comb begin
    for (int hyp = 0; hyp < Hyps; hyp++) begin
      for (int comp = 0; comp < Comps; comp++) begin
        step0_upleft[hyp][comp] = get_comp(step0_corner[hyp], comp);
      end
    end
  end

  // ===========================================================================
  // Left neighbours
  // ===========================================================================

  // The block before finishes line 0 at its offset 3 and line 1 at offset 4.
  // When the next block starts right behind it the choice between its two
  // hypotheses is made on the way in, otherwise from the held copy.
  sch_ycc_t real0_pixel;
  sch_ycc_t real1_pixel;
  sch_smp_t real0       [Comps];
  sch_smp_t real1       [Comps];
  sch_smp_t other0      [Comps];
  sch_smp_t other1      [Comps];
  sch_smp_t real0_next  [Comps];
  sch_smp_t real1_next  [Comps];
  sch_smp_t other0_next [Comps];
  sch_smp_t other1_next [Comps];
  sch_smp_t left0       [ Hyps] [Comps];
  sch_smp_t left1       [ Hyps] [Comps];
  logic     behind0;
  logic     behind1;

  always_comb begin
    for (int comp = 0; comp < Comps; comp++) begin
      real0[comp]       = get_comp(real0_pixel, comp);
      real1[comp]       = get_comp(real1_pixel, comp);
      real0_next[comp]  = loop.last_dpcm ? step0_rec[HypA][comp][1] : step0_rec[HypB][comp][1];
      real1_next[comp]  = loop.last_dpcm ? step1_rec[HypA][comp][1] : step1_rec[HypB][comp][1];
      other0_next[comp] = get_comp(loop.w_left[loop.last_dpcm][0], comp);
      other1_next[comp] = get_comp(loop.w_left[loop.last_dpcm][1], comp);

      left0[HypA][comp] = behind0 ? real0_next[comp] : real0[comp];
      left0[HypB][comp] = behind0 ? other0_next[comp] : other0[comp];
      left1[HypA][comp] = behind1 ? real1_next[comp] : real1[comp];
      left1[HypB][comp] = other1[comp];
    end
  end

  // A block launched at offset 3 of the block before starts right behind
  // it. These flags select the bypass in place of at[4] and at[5], whose
  // fanout is large.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      behind0 <= 1'b0;
      behind1 <= 1'b0;
    end else begin
      behind0 <= loop.launch && at[3];
      behind1 <= behind0;
    end
  end

  always_ff @(posedge clk) begin
    if (at[4]) begin
      real0_pixel <= pixel_of(real0_next[0], real0_next[1], real0_next[2]);
      other0      <= other0_next;
      other1      <= other1_next;
    end
    if (at[5]) begin
      real1_pixel <= pixel_of(real1_next[0], real1_next[1], real1_next[2]);
    end
  end

  // ===========================================================================
  // Line 0 steps
  // ===========================================================================

  // Neighbours and sources of both columns
  sch_smp_t line0_a    [ Hyps][Comps];
  sch_smp_t line0_b    [Comps][    2];
  sch_smp_t line0_c    [ Hyps][Comps] [2];
  sch_smp_t line0_x    [Comps][    2];
  sch_smp_t rem0_next  [ Hyps][Comps] [2];
  sch_smp_t error0_next[ Hyps][Comps] [2];
  sch_smp_t rec0_next  [ Hyps][Comps] [2];
  sch_smp_t upleft_next[ Hyps][Comps];

  always_comb begin
    for (int comp = 0; comp < Comps; comp++) begin
      line0_x[comp][0] = get_comp(next0_src[0], comp);
      line0_x[comp][1] = get_comp(next0_src[1], comp);
      line0_b[comp][0] = get_comp(next0_p1[1], comp);
      line0_b[comp][1] = get_comp(next0_p1[2], comp);
    end

    for (int hyp = 0; hyp < Hyps; hyp++) begin
      for (int comp = 0; comp < Comps; comp++) begin
        line0_c[hyp][comp][0] = get_comp(next0_p1[0], comp);
        line0_c[hyp][comp][1] = line0_b[comp][0];
        if (line0_first[hyp][comp]) begin
          line0_a[hyp][comp] = line0_restart[hyp][comp] ? line0_b[comp][0] : left0[hyp][comp];
          if (line0_restart[hyp][comp]) begin
            line0_c[hyp][comp][0] = line0_b[comp][0];
          end
          upleft_next[hyp][comp] = line0_a[hyp][comp];
        end else begin
          line0_a[hyp][comp]     = step0_rec[hyp][comp][1];
          upleft_next[hyp][comp] = step0_rec[hyp][comp][1];
        end

        error0_next[hyp][comp][0] = dpcm_error(
          line0_pred,
          line0_a[hyp][comp],
          line0_b[comp][0],
          line0_c[hyp][comp][0],
          line0_x[comp][0],
          comp,
          depth10
        );
        rem0_next[hyp][comp][0] = pow2_remainder(error0_next[hyp][comp][0], line0_shift[comp]);
        error0_next[hyp][comp][1] = dpcm_error_after(
          line0_pred,
          line0_x[comp][0],
          rem0_next[hyp][comp][0],
          line0_b[comp][1],
          line0_c[hyp][comp][1],
          line0_x[comp][1],
          comp,
          depth10
        );
        rem0_next[hyp][comp][1] = pow2_remainder(error0_next[hyp][comp][1], line0_shift[comp]);
        for (int column = 0; column < 2; column++) begin
          rec0_next[hyp][comp][column] =
              clamp_comp(line0_x[comp][column] - rem0_next[hyp][comp][column], comp, depth10);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (line0_active) begin
      step0_rec <= rec0_next;
      for (int hyp = 0; hyp < Hyps; hyp++) begin
        for (int comp = 0; comp < Comps; comp++) begin
          for (int column = 0; column < 2; column++) begin
            step0_error[hyp][comp][column] <= ErrW'(error0_next[hyp][comp][column]);
          end
        end
        step0_corner[hyp] <= pixel_of(
            upleft_next[hyp][0], upleft_next[hyp][1], upleft_next[hyp][2]
        );
      end
      step0_src <= line0_x;
      for (int comp = 0; comp < Comps; comp++) begin
        step0_k[comp] <= line0_k[comp][line0_step[1]];
      end
      step0_index     <= line0_step;
      step0_shift     <= line0_shift;
      step0_seg_first <= line0_seg_first;
    end
  end

  // ===========================================================================
  // Line 1 steps
  // ===========================================================================

  // Upper neighbours from line 0 of the same hypothesis
  sch_smp_t line1_a    [ Hyps][Comps];
  sch_smp_t line1_b    [ Hyps][Comps] [2];
  sch_smp_t line1_c    [ Hyps][Comps] [2];
  sch_smp_t line1_x    [Comps][    2];
  sch_smp_t rem1_next  [ Hyps][Comps] [2];
  sch_smp_t error1_next[ Hyps][Comps] [2];
  sch_smp_t rec1_next  [ Hyps][Comps] [2];

  always_comb begin
    for (int comp = 0; comp < Comps; comp++) begin
      line1_x[comp][0] = get_comp(next1_src[0], comp);
      line1_x[comp][1] = get_comp(next1_src[1], comp);
    end

    for (int hyp = 0; hyp < Hyps; hyp++) begin
      for (int comp = 0; comp < Comps; comp++) begin
        line1_b[hyp][comp][0] = step0_rec[hyp][comp][0];
        line1_b[hyp][comp][1] = step0_rec[hyp][comp][1];
        line1_c[hyp][comp][0] = step0_upleft[hyp][comp];
        line1_c[hyp][comp][1] = step0_rec[hyp][comp][0];
        if (line1_first[hyp][comp]) begin
          line1_a[hyp][comp] = line1_restart[hyp][comp] ? line1_b[hyp][comp][0] : left1[hyp][comp];
          if (line1_restart[hyp][comp]) begin
            line1_c[hyp][comp][0] = line1_b[hyp][comp][0];
          end
        end else begin
          line1_a[hyp][comp] = step1_rec[hyp][comp][1];
        end

        error1_next[hyp][comp][0] = dpcm_error(
          line1_pred,
          line1_a[hyp][comp],
          line1_b[hyp][comp][0],
          line1_c[hyp][comp][0],
          line1_x[comp][0],
          comp,
          depth10
        );
        rem1_next[hyp][comp][0] = pow2_remainder(error1_next[hyp][comp][0], line1_shift[comp]);
        error1_next[hyp][comp][1] = dpcm_error_after(
          line1_pred,
          line1_x[comp][0],
          rem1_next[hyp][comp][0],
          line1_b[hyp][comp][1],
          line1_c[hyp][comp][1],
          line1_x[comp][1],
          comp,
          depth10
        );
        rem1_next[hyp][comp][1] = pow2_remainder(error1_next[hyp][comp][1], line1_shift[comp]);
        for (int column = 0; column < 2; column++) begin
          rec1_next[hyp][comp][column] =
              clamp_comp(line1_x[comp][column] - rem1_next[hyp][comp][column], comp, depth10);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (line1_active) begin
      step1_rec <= rec1_next;
      for (int hyp = 0; hyp < Hyps; hyp++) begin
        for (int comp = 0; comp < Comps; comp++) begin
          for (int column = 0; column < 2; column++) begin
            step1_error[hyp][comp][column] <= ErrW'(error1_next[hyp][comp][column]);
          end
        end
      end
      step1_src       <= line1_x;
      step1_index     <= line1_step;
      step1_shift     <= line1_shift;
      step1_seg_first <= line1_seg_first;
      step1_pred      <= line1_pred;
    end

    // Line 1 takes the k of its groups from line 0 in its first and third
    // steps, and the code takes them at offset 3. Line 0 is reloaded no
    // earlier than the end of offset 3, so no copy of its own is needed.
    if (line1_active && !line1_step[0]) begin
      for (int comp = 0; comp < Comps; comp++) begin
        step1_k[comp] <= line0_k[comp][2+int'(line1_step[1])];
      end
    end
    if (at[3]) begin
      step1_kctx <= line0_k;
    end
  end

  // Levels of the registered steps, off the loop
  sch_level_t step0_level[Hyps][Comps][2];
  sch_level_t step1_level[Hyps][Comps][2];

  always_comb begin
    for (int hyp = 0; hyp < Hyps; hyp++) begin
      for (int comp = 0; comp < Comps; comp++) begin
        for (int column = 0; column < 2; column++) begin
          step0_level[hyp][comp][column] =
              quant_pow2(SmpW'(step0_error[hyp][comp][column]), step0_shift[comp]);
          step1_level[hyp][comp][column] =
              quant_pow2(SmpW'(step1_error[hyp][comp][column]), step1_shift[comp]);
        end
      end
    end
  end

  // ===========================================================================
  // Lengths and distortion
  // ===========================================================================

  // Each step measured a clock later
  map_t                     mapped   [Hyps] [Comps] [BlockPixels];
  sch_smp_t                 rec_all  [Hyps] [Comps] [BlockPixels];
  logic     [GroupLenW-1:0] group_len[Hyps] [Comps] [          4];
  logic     [    DistW-1:0] dist0    [Hyps];
  logic     [    DistW-1:0] dist1    [Hyps];

  sch_val_t                 map0_now [Hyps] [Comps] [          2];
  sch_val_t                 map1_now [Hyps] [Comps] [          2];
  logic     [GroupLenW-1:0] len0_now [Hyps] [Comps];
  logic     [GroupLenW-1:0] len1_now [Hyps] [Comps];
  logic     [    DistW-1:0] dist0_now[Hyps];
  logic     [    DistW-1:0] dist1_now[Hyps];

  always_comb begin
    for (int hyp = 0; hyp < Hyps; hyp++) begin
      dist0_now[hyp] = '0;
      dist1_now[hyp] = '0;
      for (int comp = 0; comp < Comps; comp++) begin
        len0_now[hyp][comp] = '0;
        len1_now[hyp][comp] = '0;
        for (int column = 0; column < 2; column++) begin
          map0_now[hyp][comp][column] = map_signed(step0_level[hyp][comp][column]);
          map1_now[hyp][comp][column] = map_signed(step1_level[hyp][comp][column]);
          len0_now[hyp][comp] = len0_now[hyp][comp] +
              GroupLenW'(gr_length(map0_now[hyp][comp][column], step0_k[comp], depth10));
          len1_now[hyp][comp] = len1_now[hyp][comp] +
              GroupLenW'(gr_length(map1_now[hyp][comp][column], step1_k[comp], depth10));
          dist0_now[hyp] = dist0_now[hyp] +
              weighted_square(step0_src[comp][column] - step0_rec[hyp][comp][column], comp);
          dist1_now[hyp] = dist1_now[hyp] +
              weighted_square(step1_src[comp][column] - step1_rec[hyp][comp][column], comp);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (measure0) begin
      for (int hyp = 0; hyp < Hyps; hyp++) begin
        dist0[hyp] <= (step0_index == '0) ? dist0_now[hyp] : dist0[hyp] + dist0_now[hyp];
        for (int comp = 0; comp < Comps; comp++) begin
          group_len[hyp][comp][int'(step0_index[1])] <= step0_index[0] ?
              group_len[hyp][comp][int'(step0_index[1])] + len0_now[hyp][comp] :
              len0_now[hyp][comp];
          for (int column = 0; column < 2; column++) begin
            mapped[hyp][comp][2*step0_index+column]  <= MapW'(map0_now[hyp][comp][column]);
            rec_all[hyp][comp][2*step0_index+column] <= step0_rec[hyp][comp][column];
          end
        end
      end
    end
    if (measure1) begin
      for (int hyp = 0; hyp < Hyps; hyp++) begin
        dist1[hyp] <= (step1_index == '0) ? dist1_now[hyp] : dist1[hyp] + dist1_now[hyp];
        for (int comp = 0; comp < Comps; comp++) begin
          group_len[hyp][comp][2+int'(step1_index[1])] <= step1_index[0] ?
              group_len[hyp][comp][2+int'(step1_index[1])] + len1_now[hyp][comp] :
              len1_now[hyp][comp];
          for (int column = 0; column < 2; column++) begin
            mapped[hyp][comp][8+2*step1_index+column]  <= MapW'(map1_now[hyp][comp][column]);
            rec_all[hyp][comp][8+2*step1_index+column] <= step1_rec[hyp][comp][column];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  // At offset 5 the last two columns of line 1 are still in the step
  // register, and the decision of the block before picks the hypothesis. That
  // decision is already the latest one at offset 4, so the pick is registered
  // then to keep its fanout off the loop path.
  logic                 chosen;
  sch_blk_t             recon_now;
  logic     [CostW-1:0] cost_now;

  always_ff @(posedge clk) begin
    chosen <= loop.last_dpcm ? 1'(HypA) : 1'(HypB);
  end

  // The cost is the sum of the group lengths of the chosen hypothesis.
  always_comb begin
    cost_now = CostW'(HeaderBits);
    for (int comp = 0; comp < Comps; comp++) begin
      for (int group = 0; group < 4; group++) begin
        cost_now = cost_now + CostW'(group_len[chosen][comp][group]);
      end
      cost_now = cost_now + CostW'(len1_now[chosen][comp]);
    end
  end

  always_comb begin
    recon_now = '0;
    for (int comp = 0; comp < Comps; comp++) begin
      for (int pixel = 0; pixel < BlockPixels - 2; pixel++) begin
        recon_now[pixel] = set_comp(recon_now[pixel], comp, rec_all[chosen][comp][pixel]);
      end
      recon_now[14] = set_comp(recon_now[14], comp, step1_rec[chosen][comp][0]);
      recon_now[15] = set_comp(recon_now[15], comp, step1_rec[chosen][comp][1]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop.done <= 1'b0;
    end else begin
      loop.done <= at[5];
    end
  end

  always_ff @(posedge clk) begin
    if (at[5]) begin
      loop.cost         <= cost_now;
      loop.distortion   <= dist0[chosen] + dist1[chosen] + dist1_now[chosen];

      loop.code.mode    <= ModeDpcm;
      loop.code.two     <= 1'b0;
      loop.code.map     <= '0;
      loop.code.offset  <= '0;
      loop.code.pred    <= step1_pred;
      loop.code.hdr_len <= HdrLenW'(HeaderBits);
      for (int comp = 0; comp < Comps; comp++) begin
        for (int pixel = 0; pixel < BlockPixels - 2; pixel++) begin
          loop.code.comp[comp].val[pixel] <= ValW'(mapped[chosen][comp][pixel]);
        end
        loop.code.comp[comp].val[14] <= ValW'(MapW'(map1_now[chosen][comp][0]));
        loop.code.comp[comp].val[15] <= ValW'(MapW'(map1_now[chosen][comp][1]));
        loop.code.comp[comp].k <= step1_kctx[comp];
        loop.code.comp[comp].len[0] <= group_len[chosen][comp][0];
        loop.code.comp[comp].len[1] <= group_len[chosen][comp][1];
        loop.code.comp[comp].len[2] <= group_len[chosen][comp][2];
        loop.code.comp[comp].len[3] <= group_len[chosen][comp][3] + len1_now[chosen][comp];
      end

      for (int pixel = 0; pixel < BlockPixels; pixel++) begin
        loop.recon[pixel] <= recon_now[pixel];
      end
    end
  end

endmodule
