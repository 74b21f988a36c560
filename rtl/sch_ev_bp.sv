// =============================================================================
// sch_ev_bp.sv : block-prediction candidate
// =============================================================================

module sch_ev_bp
  import sch_pkg::*;
  import sch_pred_pkg::*;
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
  // Constants
  // ===========================================================================

  localparam int Comps = 3;
  localparam int Groups = 4;
  localparam int GroupPixels = BlockPixels / Groups;
  localparam int Lines = 2;
  localparam int Offsets = 32;
  localparam int OffsetsPerPhase = 8;
  localparam int Phases = Offsets / OffsetsPerPhase;
  localparam int PhaseW = $clog2(Phases);
  localparam int OffsetW = $clog2(Offsets);
  localparam int WindowCols = Offsets + BlockW - 1;
  localparam int PhaseCols = OffsetsPerPhase + BlockW - 1;
  localparam int HeaderBits = 7;

  // sums of absolute differences, 8 columns of one line and then the block
  localparam int DiffW = CW;
  localparam int LineSadW = DiffW + 3;
  localparam int SadW = LineSadW + 3;
  localparam int KeyW = SadW + OffsetW;

  // errors of in-range samples, their weighted squares and sums
  localparam int ErrW = CW + 1;
  localparam int PixelDistW = 2 * (ErrW - 1) + 5;

  typedef sch_ycc_t [Lines-1:0][WindowCols-1:0] window_t;
  typedef logic [KeyW-1:0] key_t;
  typedef logic signed [ErrW-1:0] err_t;
  typedef err_t [Comps-1:0][BlockPixels-1:0] errors_t;
  typedef logic [Comps-1:0][ShiftW-1:0] shifts_t;
  typedef sch_level_t [Comps-1:0][BlockPixels-1:0] levels_t;
  typedef sch_smp_t [Comps-1:0][BlockPixels-1:0] residuals_t;
  typedef sch_val_t [Comps-1:0][BlockPixels-1:0] mapped_t;
  typedef logic [Comps-1:0][Groups-1:0][GroupLenW-1:0] lengths_t;

  // Search order: 0, -1, +1, -2, +2 and so on, so that the lowest key among
  // equal sums is the smallest |o| with the negative offset first.
  function automatic logic [OffsetW-1:0] rank_of(int index);
    int offset;
    offset = index - Offsets / 2;
    if (offset < 0) return OffsetW'(-2 * offset - 1);
    return OffsetW'(2 * offset);
  endfunction

  function automatic logic [OffsetW-1:0] index_of(logic [OffsetW-1:0] rank);
    int half;
    half = (int'(rank) + 1) >> 1;
    return OffsetW'(rank[0] ? Offsets / 2 - half : Offsets / 2 + half);
  endfunction

  function automatic logic [DiffW-1:0] abs_diff(sch_smp_t a, sch_smp_t b);
    sch_smp_t difference;
    difference = a - b;
    return (difference < 0) ? DiffW'(-difference) : DiffW'(difference);
  endfunction

  function automatic key_t lower(key_t a, key_t b);
    return (b < a) ? b : a;
  endfunction

  function automatic logic [PixelDistW-1:0] pixel_dist(err_t error_y, err_t error_co,
                                                       err_t error_cg);
    logic [2*ErrW-1:0] square_y;
    logic [2*ErrW-1:0] square_co;
    logic [2*ErrW-1:0] square_cg;
    square_y  = (2 * ErrW)'(error_y) * (2 * ErrW)'(error_y);
    square_co = (2 * ErrW)'(error_co) * (2 * ErrW)'(error_co);
    square_cg = (2 * ErrW)'(error_cg) * (2 * ErrW)'(error_cg);
    return PixelDistW'(DistWeightY * square_y + DistWeightCo * square_co +
                      DistWeightCg * square_cg);
  endfunction

  // ===========================================================================
  // Pipeline control
  // ===========================================================================

  // Every stage moves only when the output register is free, so a stall
  // holds the whole pipeline in place. The skid register takes a block
  // whenever it is empty, so that a stall or a search in progress does not
  // hold the neighbourhood store's fork.
  typedef struct packed {
    sch_blk_t       pix;
    window_t        above;
    logic           above_valid;
    sch_tag_t       tag;
    logic [QpW-1:0] qp;
    sch_kctx_t      k;
    logic           depth10;
  } entry_t;

  logic                advance;
  logic                out_valid;
  logic                out_ready;
  logic                hold_ready;
  sch_code_t           out_code;
  sch_blk_t            out_recon;
  logic                in_valid;
  logic   [PhaseW-1:0] phase;
  logic                last_phase;
  logic                in_slot;
  logic                in_load;
  logic                in_fill;
  entry_t              entry_in;
  entry_t              entry_out;
  logic                entry_valid;

  assign advance    = out_ready;
  assign last_phase = phase == PhaseW'(Phases - 1);
  assign in_slot    = !in_valid || last_phase;
  assign in_load    = advance && in_slot;
  assign in_fill    = in_load && entry_valid;

  always_comb begin
    entry_in.pix         = nbr.pix;
    entry_in.above_valid = nbr.above_valid;
    entry_in.tag         = nbr.tag;
    entry_in.qp          = nbr.qp;
    entry_in.k           = nbr.k;
    entry_in.depth10     = SCH_HAS_10BIT && cfg.fmt.depth10;
    for (int line = 0; line < Lines; line++) begin
      entry_in.above[line] = nbr.above[line][WindowCols-1:0];
    end
  end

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

  // ===========================================================================
  // Input register
  // ===========================================================================

  // The block stays four clocks while one phase of eight offsets is searched
  // per clock. The window rotates by eight columns a phase, so that every
  // phase reads its columns from the same flops and no phase mux sits in
  // front of the adder trees.
  sch_blk_t            in_pix;
  window_t             in_above;
  logic                in_above_valid;
  sch_tag_t            in_tag;
  logic      [QpW-1:0] in_qp;
  sch_kctx_t           in_k;
  logic                in_depth10;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      phase    <= '0;
    end else if (advance) begin
      if (in_slot) begin
        in_valid <= entry_valid;
        phase    <= '0;
      end else begin
        phase <= phase + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_fill) begin
      in_pix         <= entry_out.pix;
      in_above_valid <= entry_out.above_valid;
      in_tag         <= entry_out.tag;
      in_qp          <= entry_out.qp;
      in_k           <= entry_out.k;
      in_depth10     <= entry_out.depth10;
    end
  end

  always_ff @(posedge clk) begin
    if (in_fill) begin
      for (int line = 0; line < Lines; line++) begin
        in_above[line] <= entry_out.above[line];
      end
    end else if (advance && in_valid && !last_phase) begin
      for (int line = 0; line < Lines; line++) begin
        for (int col = 0; col < WindowCols; col++) begin
          in_above[line][col] <= in_above[line][(col+OffsetsPerPhase)%WindowCols];
        end
      end
    end
  end

  // ===========================================================================
  // Offsets of the phase
  // ===========================================================================

  logic [OffsetW-1:0] phase_rank [OffsetsPerPhase];
  logic               phase_legal[OffsetsPerPhase];

  // An offset is legal when its eight columns lie inside the slice. Only the
  // two blocks on each side of the block matter, because |o| is at most 16.
  always_comb begin
    logic [BlockColW-1:0] blocks_right;
    int                   room_left;
    int                   room_right;
    blocks_right = in_tag.slice_blocks - in_tag.col - 1'b1;
    room_left    = (in_tag.col >= BlockColW'(2)) ? 2 * BlockW : BlockW * int'(in_tag.col);
    room_right   = (blocks_right >= BlockColW'(2)) ? 2 * BlockW : BlockW * int'(blocks_right);
    for (int m = 0; m < OffsetsPerPhase; m++) begin
      int index;
      int offset;
      index = OffsetsPerPhase * int'(phase) + m;
      offset = index - Offsets / 2;
      phase_rank[m] = rank_of(index);
      phase_legal[m] = offset >= -room_left && offset <= room_right &&
          (in_above_valid || offset == 0);
    end
  end

  // ===========================================================================
  // Search stage 1: line sums
  // ===========================================================================

  sch_ycc_t [   Lines-1:0][PhaseCols-1:0] phase_cols;
  logic     [LineSadW-1:0]                line_sad_next[OffsetsPerPhase][Lines][Comps];

  always_comb begin
    for (int line = 0; line < Lines; line++) begin
      phase_cols[line] = in_above[line][PhaseCols-1:0];
    end
  end

  always_comb begin
    for (int m = 0; m < OffsetsPerPhase; m++) begin
      for (int line = 0; line < Lines; line++) begin
        for (int comp = 0; comp < Comps; comp++) begin
          line_sad_next[m][line][comp] = '0;
          for (int j = 0; j < BlockW; j++) begin
            line_sad_next[m][line][comp] = line_sad_next[m][line][comp] +
                LineSadW'(abs_diff(get_comp(in_pix[BlockW*line+j], comp),
                                   get_comp(phase_cols[line][m+j], comp)));
          end
        end
      end
    end
  end

  logic                s1_valid;
  logic [  PhaseW-1:0] s1_phase;
  logic [LineSadW-1:0] s1_line_sad[OffsetsPerPhase] [Lines][Comps];
  logic [ OffsetW-1:0] s1_rank    [OffsetsPerPhase];
  logic                s1_legal   [OffsetsPerPhase];
  logic                s1_zero;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (advance) begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && in_valid) begin
      s1_phase    <= phase;
      s1_line_sad <= line_sad_next;
      s1_rank     <= phase_rank;
      s1_legal    <= phase_legal;
      s1_zero     <= !in_above_valid;
    end
  end

  // ===========================================================================
  // Search stage 2: keys
  // ===========================================================================

  // Without a line pair above only offset 0 is legal, and its sum is taken as
  // zero so that no unspecified column reaches the key.
  key_t key_next[OffsetsPerPhase];

  always_comb begin
    for (int m = 0; m < OffsetsPerPhase; m++) begin
      logic [SadW-1:0] sad;
      sad = '0;
      for (int line = 0; line < Lines; line++) begin
        for (int comp = 0; comp < Comps; comp++) begin
          sad = sad + SadW'(s1_line_sad[m][line][comp]);
        end
      end
      if (!s1_legal[m]) begin
        key_next[m] = '1;
      end else if (s1_zero) begin
        key_next[m] = {SadW'(0), s1_rank[m]};
      end else begin
        key_next[m] = {sad, s1_rank[m]};
      end
    end
  end

  logic              s2_valid;
  logic [PhaseW-1:0] s2_phase;
  key_t              s2_key   [OffsetsPerPhase];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else if (advance) begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s1_valid) begin
      s2_phase <= s1_phase;
      s2_key   <= key_next;
    end
  end

  // ===========================================================================
  // Search stage 3: lowest key
  // ===========================================================================

  // Illegal offsets carry the all-ones key, which no legal sum reaches.
  // Offset 0 is always legal, so the block's lowest key is a legal one.
  key_t phase_best;
  key_t best_key;
  logic best_done;

  always_comb begin
    key_t pair[4];
    key_t quad[2];
    for (int m = 0; m < 4; m++) begin
      pair[m] = lower(s2_key[2*m], s2_key[2*m+1]);
    end
    quad[0]    = lower(pair[0], pair[1]);
    quad[1]    = lower(pair[2], pair[3]);
    phase_best = lower(quad[0], quad[1]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_done <= 1'b0;
    end else if (advance) begin
      best_done <= s2_valid && s2_phase == PhaseW'(Phases - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s2_valid) begin
      if (s2_phase == '0) begin
        best_key <= phase_best;
      end else begin
        best_key <= lower(best_key, phase_best);
      end
    end
  end

  // ===========================================================================
  // Hold register
  // ===========================================================================

  // The next block enters the input register before the search ends, so the
  // block and its window wait here until the offset is known.
  sch_blk_t            hold_pix;
  window_t             hold_above;
  logic                hold_above_valid;
  sch_tag_t            hold_tag;
  logic      [QpW-1:0] hold_qp;
  sch_kctx_t           hold_k;
  logic                hold_depth10;

  always_ff @(posedge clk) begin
    if (advance && in_valid && last_phase) begin
      hold_pix <= in_pix;
      for (int line = 0; line < Lines; line++) begin
        for (int col = 0; col < WindowCols; col++) begin
          hold_above[line][col] <= in_above[line][(col+WindowCols-(Phases-1)*OffsetsPerPhase)%WindowCols];
        end
      end
      hold_above_valid <= in_above_valid;
      hold_tag         <= in_tag;
      hold_qp          <= in_qp;
      hold_k           <= in_k;
      hold_depth10     <= in_depth10;
    end
  end

  // ===========================================================================
  // Reference stage
  // ===========================================================================

  // The residual against the chosen reference is registered before the
  // quantizer, because the window mux behind the search result leaves no
  // time for the quantizer in the same clock.
  logic       [OffsetW-1:0] best_index;
  residuals_t               residual_next;
  shifts_t                  shift_now;

  assign best_index = index_of(best_key[OffsetW-1:0]);

  // a decoder predicts row 0 from the midpoints, so the candidate does too
  always_comb begin
    for (int i = 0; i < BlockPixels; i++) begin
      for (int comp = 0; comp < Comps; comp++) begin
        sch_smp_t value;
        value = hold_above_valid ? get_comp(hold_above[i/BlockW][int'(best_index)+i%BlockW], comp) :
            comp_mid(comp, hold_depth10);
        residual_next[comp][i] = get_comp(hold_pix[i], comp) - value;
      end
    end
  end

  always_comb begin
    for (int comp = 0; comp < Comps; comp++) begin
      shift_now[comp] = shift_of(comp, hold_qp);
    end
  end

  logic                     sel_valid;
  sch_blk_t                 sel_pix;
  residuals_t               sel_residual;
  logic                     sel_offered;
  logic       [OffsetW-1:0] sel_index;
  sch_tag_t                 sel_tag;
  logic       [    QpW-1:0] sel_qp;
  shifts_t                  sel_shift;
  sch_kctx_t                sel_k;
  logic                     sel_depth10;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
    end else if (advance) begin
      sel_valid <= best_done;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && best_done) begin
      sel_pix      <= hold_pix;
      sel_residual <= residual_next;
      sel_offered  <= hold_above_valid;
      sel_index    <= best_index;
      sel_tag      <= hold_tag;
      sel_qp       <= hold_qp;
      sel_shift    <= shift_now;
      sel_k        <= hold_k;
      sel_depth10  <= hold_depth10;
    end
  end

  // ===========================================================================
  // Quantizer stage
  // ===========================================================================

  // The reconstruction is taken from the quantizer remainder here, as
  // clamp(source - remainder), and its error as the source minus that, so
  // that the squares of the distortion stage do not wait behind a
  // subtraction.
  levels_t  level_next;
  errors_t  error_next;
  sch_blk_t recon_next;

  always_comb begin
    for (int i = 0; i < BlockPixels; i++) begin
      recon_next[i] = '0;
    end
    for (int comp = 0; comp < Comps; comp++) begin
      for (int i = 0; i < BlockPixels; i++) begin
        sch_smp_t source;
        sch_smp_t remainder;
        sch_smp_t unclamped;
        sch_smp_t low;
        sch_smp_t high;
        source = get_comp(sel_pix[i], comp);
        remainder = pow2_remainder(sel_residual[comp][i], sel_shift[comp]);
        unclamped = source - remainder;
        low = comp_low(comp, sel_depth10);
        high = comp_high(comp, sel_depth10);
        level_next[comp][i] = quant_pow2(sel_residual[comp][i], sel_shift[comp]);
        if (unclamped < low) begin
          recon_next[i] = set_comp(recon_next[i], comp, low);
          error_next[comp][i] = ErrW'(source - low);
        end else if (unclamped > high) begin
          recon_next[i] = set_comp(recon_next[i], comp, high);
          error_next[comp][i] = ErrW'(source - high);
        end else begin
          recon_next[i] = set_comp(recon_next[i], comp, unclamped);
          error_next[comp][i] = ErrW'(remainder);
        end
      end
    end
  end

  logic                    q1_valid;
  errors_t                 q1_error;
  sch_blk_t                q1_recon;
  levels_t                 q1_level;
  logic                    q1_offered;
  logic      [OffsetW-1:0] q1_index;
  sch_tag_t                q1_tag;
  logic      [    QpW-1:0] q1_qp;
  sch_kctx_t               q1_k;
  logic                    q1_depth10;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q1_valid <= 1'b0;
    end else if (advance) begin
      q1_valid <= sel_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && sel_valid) begin
      q1_error   <= error_next;
      q1_recon   <= recon_next;
      q1_level   <= level_next;
      q1_offered <= sel_offered;
      q1_index   <= sel_index;
      q1_tag     <= sel_tag;
      q1_qp      <= sel_qp;
      q1_k       <= sel_k;
      q1_depth10 <= sel_depth10;
    end
  end

  // ===========================================================================
  // Code lengths
  // ===========================================================================

  mapped_t  mapped_next;
  lengths_t length_next;

  always_comb begin
    for (int comp = 0; comp < Comps; comp++) begin
      for (int i = 0; i < BlockPixels; i++) begin
        mapped_next[comp][i] = map_signed(q1_level[comp][i]);
      end
      for (int g = 0; g < Groups; g++) begin
        length_next[comp][g] = '0;
        for (int j = 0; j < GroupPixels; j++) begin
          length_next[comp][g] = length_next[comp][g] +
              GroupLenW'(gr_length(mapped_next[comp][GroupPixels*g+j], q1_k[comp][g], q1_depth10));
        end
      end
    end
  end

  logic                    q2_valid;
  sch_blk_t                q2_recon;
  errors_t                 q2_error;
  mapped_t                 q2_mapped;
  lengths_t                q2_length;
  logic                    q2_offered;
  logic      [OffsetW-1:0] q2_index;
  sch_tag_t                q2_tag;
  logic      [    QpW-1:0] q2_qp;
  sch_kctx_t               q2_k;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q2_valid <= 1'b0;
    end else if (advance) begin
      q2_valid <= q1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && q1_valid) begin
      q2_recon   <= q1_recon;
      q2_error   <= q1_error;
      q2_mapped  <= mapped_next;
      q2_length  <= length_next;
      q2_offered <= q1_offered;
      q2_index   <= q1_index;
      q2_tag     <= q1_tag;
      q2_qp      <= q1_qp;
      q2_k       <= q1_k;
    end
  end

  // ===========================================================================
  // Distortion and cost
  // ===========================================================================

  // The pixel distortions are summed in the output stage, because the
  // squares leave no time for the sum here.
  logic [PixelDistW-1:0] pixel_dist_next[BlockPixels];
  logic [     CostW-1:0] cost_next;

  always_comb begin
    for (int i = 0; i < BlockPixels; i++) begin
      pixel_dist_next[i] = pixel_dist(q2_error[0][i], q2_error[1][i], q2_error[2][i]);
    end
    cost_next = CostW'(HeaderBits);
    for (int comp = 0; comp < Comps; comp++) begin
      for (int g = 0; g < Groups; g++) begin
        cost_next = cost_next + CostW'(q2_length[comp][g]);
      end
    end
  end

  logic                       q3_valid;
  sch_blk_t                   q3_recon;
  logic      [PixelDistW-1:0] q3_pixel_dist[BlockPixels];
  logic      [     CostW-1:0] q3_cost;
  mapped_t                    q3_mapped;
  lengths_t                   q3_length;
  logic                       q3_offered;
  logic      [   OffsetW-1:0] q3_index;
  sch_tag_t                   q3_tag;
  logic      [       QpW-1:0] q3_qp;
  sch_kctx_t                  q3_k;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q3_valid <= 1'b0;
    end else if (advance) begin
      q3_valid <= q2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && q2_valid) begin
      q3_recon      <= q2_recon;
      q3_pixel_dist <= pixel_dist_next;
      q3_cost       <= cost_next;
      q3_mapped     <= q2_mapped;
      q3_length     <= q2_length;
      q3_offered    <= q2_offered;
      q3_index      <= q2_index;
      q3_tag        <= q2_tag;
      q3_qp         <= q2_qp;
      q3_k          <= q2_k;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  sch_code_t             code_next;
  logic      [DistW-1:0] dist_next;

  always_comb begin
    code_next         = '0;
    code_next.mode    = ModeBp;
    code_next.offset  = q3_index;
    code_next.hdr_len = HdrLenW'(HeaderBits);
    for (int comp = 0; comp < Comps; comp++) begin
      code_next.comp[comp].val = q3_mapped[comp];
      code_next.comp[comp].k   = q3_k[comp];
      code_next.comp[comp].len = q3_length[comp];
    end
    dist_next = '0;
    for (int i = 0; i < BlockPixels; i++) begin
      dist_next = dist_next + DistW'(q3_pixel_dist[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (advance && q3_valid) begin
      out_valid <= 1'b1;
    end else if (hold_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && q3_valid) begin
      cand.tag        <= q3_tag;
      cand.qp         <= q3_qp;
      cand.offered    <= q3_offered;
      cand.distortion <= dist_next;
      cand.cost       <= q3_cost;
      out_code        <= code_next;
      out_recon       <= q3_recon;
    end
  end

  // The output register is free once its score is taken and its code and
  // reconstruction have moved into the hold, where they wait until the
  // decision retires them (section 11.5 of the design description). The
  // stages stop only while a finished candidate waits in the last stage, so
  // a candidate that waits in the output register for the retire of the
  // block before costs the search no clock.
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

  assign out_ready = hold_ready || !q3_valid;

endmodule
