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
  localparam int Slots = 2;
  localparam int SlotCountW = 2;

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
  // Output ready
  // ===========================================================================

  logic      advance;
  logic      out_valid;
  logic      out_ready;
  logic      hold_ready;
  sch_code_t out_code;
  sch_blk_t  out_recon;

  assign advance = out_ready;

  // ===========================================================================
  // Block slots
  // ===========================================================================

  // Each block is stored once, in one of two slots, from its take until the
  // quantizer has read its source pixels. The search, the reference mux and
  // the quantizer read the slot in place. Blocks pass every step in the order
  // taken, so the low bit of a two-bit count of the blocks through a step
  // names the slot of the next block there.
  typedef struct packed {
    sch_blk_t       pix;
    window_t        above;
    logic           above_valid;
    sch_tag_t       tag;
    logic [QpW-1:0] qp;
    sch_kctx_t      k;
    logic           depth10;
  } slot_t;

  slot_t                  slot_in;
  slot_t [     Slots-1:0] slots;
  logic  [SlotCountW-1:0] take_count;
  logic  [SlotCountW-1:0] search_count;
  logic  [SlotCountW-1:0] admit_count;
  logic  [SlotCountW-1:0] free_count;
  logic  [SlotCountW-1:0] held;
  logic                   take;
  logic                   admit;
  logic                   release_slot;
  logic                   write_slot;
  logic                   in_slot;
  logic                   ref_slot;
  logic                   sel_slot;

  always_comb begin
    slot_in.pix         = nbr.pix;
    slot_in.above_valid = nbr.above_valid;
    slot_in.tag         = nbr.tag;
    slot_in.qp          = nbr.qp;
    slot_in.k           = nbr.k;
    slot_in.depth10     = SCH_HAS_10BIT && cfg.fmt.depth10;
    for (int line = 0; line < Lines; line++) begin
      slot_in.above[line] = nbr.above[line][WindowCols-1:0];
    end
  end

  assign write_slot = take_count[0];
  assign in_slot    = search_count[0];
  assign ref_slot   = admit_count[0];
  assign sel_slot   = free_count[0];

  // A full slot is offered again in the clock its block leaves, because the
  // quantizer reads the source pixels before the edge that overwrites them.
  assign held       = take_count - free_count;
  assign nbr.ready  = rst_n && (held != SlotCountW'(Slots) || release_slot);
  assign take       = nbr.valid && nbr.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_count <= '0;
      free_count <= '0;
    end else begin
      if (take) take_count <= take_count + 1'b1;
      if (release_slot) free_count <= free_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      slots[write_slot] <= slot_in;
    end
  end

  // ===========================================================================
  // Search input
  // ===========================================================================

  // The search takes the oldest unsearched block and spends four clocks on
  // it, one phase of eight offsets a clock. It never waits for the candidate,
  // because each slot keeps its own lowest key.
  logic                     in_valid;
  logic                     in_fill;
  logic     [   PhaseW-1:0] phase;
  logic                     last_phase;
  sch_blk_t                 in_pix;
  window_t                  in_above;
  logic                     in_above_valid;
  logic     [BlockColW-1:0] in_col;
  logic     [BlockColW-1:0] in_blocks;

  assign in_valid       = search_count != take_count;
  assign last_phase     = phase == PhaseW'(Phases - 1);
  assign in_fill        = in_valid && phase == '0;
  assign in_pix         = slots[in_slot].pix;
  assign in_above       = slots[in_slot].above;
  assign in_above_valid = slots[in_slot].above_valid;
  assign in_col         = slots[in_slot].tag.col;
  assign in_blocks      = slots[in_slot].tag.slice_blocks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase        <= '0;
      search_count <= '0;
    end else if (in_valid) begin
      phase <= last_phase ? '0 : phase + 1'b1;
      if (last_phase) search_count <= search_count + 1'b1;
    end
  end

  // ===========================================================================
  // Offsets of the phase
  // ===========================================================================

  logic phase_legal[OffsetsPerPhase];

  // An offset is legal when its eight columns lie inside the slice. Only the
  // two blocks on each side of the block matter, because |o| is at most 16.
  always_comb begin
    logic [BlockColW-1:0] blocks_right;
    int                   room_left;
    int                   room_right;
    blocks_right = in_blocks - in_col - 1'b1;
    room_left    = (in_col >= BlockColW'(2)) ? 2 * BlockW : BlockW * int'(in_col);
    room_right   = (blocks_right >= BlockColW'(2)) ? 2 * BlockW : BlockW * int'(blocks_right);
    for (int m = 0; m < OffsetsPerPhase; m++) begin
      int offset;
      offset = OffsetsPerPhase * int'(phase) + m - Offsets / 2;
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
      for (int col = 0; col < PhaseCols; col++) begin
        phase_cols[line][col] = in_above[line][OffsetsPerPhase*int'(phase)+col];
      end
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
  logic                s1_slot;
  logic [  PhaseW-1:0] s1_phase;
  logic [LineSadW-1:0] s1_line_sad[OffsetsPerPhase] [Lines][Comps];
  logic                s1_legal   [OffsetsPerPhase];
  logic                s1_zero;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_slot     <= in_slot;
    s1_phase    <= phase;
    s1_line_sad <= line_sad_next;
    s1_legal    <= phase_legal;
    s1_zero     <= !in_above_valid;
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
      logic [OffsetW-1:0] rank;
      sad  = '0;
      rank = rank_of(OffsetsPerPhase * int'(s1_phase) + m);
      for (int line = 0; line < Lines; line++) begin
        for (int comp = 0; comp < Comps; comp++) begin
          sad = sad + SadW'(s1_line_sad[m][line][comp]);
        end
      end
      if (!s1_legal[m]) begin
        key_next[m] = '1;
      end else if (s1_zero) begin
        key_next[m] = {SadW'(0), rank};
      end else begin
        key_next[m] = {sad, rank};
      end
    end
  end

  logic              s2_valid;
  logic              s2_slot;
  logic [PhaseW-1:0] s2_phase;
  key_t              s2_key   [OffsetsPerPhase];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_slot  <= s1_slot;
    s2_phase <= s1_phase;
    s2_key   <= key_next;
  end

  // ===========================================================================
  // Search stage 3: lowest key
  // ===========================================================================

  // Illegal offsets carry the all-ones key, which no legal sum reaches.
  // Offset 0 is always legal, so the block's lowest key is a legal one.
  key_t             phase_best;
  key_t [Slots-1:0] slot_key;
  logic [Slots-1:0] slot_searched;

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
    if (s2_valid) begin
      if (s2_phase == '0) begin
        slot_key[s2_slot] <= phase_best;
      end else begin
        slot_key[s2_slot] <= lower(slot_key[s2_slot], phase_best);
      end
    end
  end

  // A slot is searched again only after its block has left, so the flag is
  // never set and cleared in the same clock.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_searched <= '0;
    end else begin
      if (s2_valid && s2_phase == PhaseW'(Phases - 1)) slot_searched[s2_slot] <= 1'b1;
      if (admit) slot_searched[ref_slot] <= 1'b0;
    end
  end

  // ===========================================================================
  // Reference stage
  // ===========================================================================

  // The quantizer stages hold one block at a time, and a block is admitted
  // as the one before moves into the output register. Each stage therefore
  // keeps its values until the output register has taken them, and later
  // stages read them in place instead of copying them along.
  logic                     best_done;
  key_t                     best_key;
  sch_blk_t                 ref_pix;
  window_t                  ref_above;
  logic                     ref_above_valid;
  logic       [    QpW-1:0] ref_qp;
  logic                     ref_depth10;
  logic       [OffsetW-1:0] best_index;
  residuals_t               residual_next;
  shifts_t                  shift_now;
  logic                     sel_valid;
  logic                     q1_valid;
  logic                     q2_valid;
  logic                     q3_valid;

  assign best_done = slot_searched[ref_slot];
  assign best_key = slot_key[ref_slot];
  assign best_index = index_of(best_key[OffsetW-1:0]);

  assign ref_pix = slots[ref_slot].pix;
  assign ref_above = slots[ref_slot].above;
  assign ref_above_valid = slots[ref_slot].above_valid;
  assign ref_qp = slots[ref_slot].qp;
  assign ref_depth10 = slots[ref_slot].depth10;

  assign admit = best_done && !sel_valid && !q1_valid && !q2_valid && (!q3_valid || advance);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admit_count <= '0;
    end else if (admit) begin
      admit_count <= admit_count + 1'b1;
    end
  end

  // The residual against the chosen reference is registered before the
  // quantizer, because the window mux behind the search result leaves no
  // time for the quantizer in the same clock. A decoder predicts row 0 from
  // the midpoints, so the candidate does too.
  always_comb begin
    for (int i = 0; i < BlockPixels; i++) begin
      for (int comp = 0; comp < Comps; comp++) begin
        sch_smp_t value;
        value = ref_above_valid ? get_comp(ref_above[i/BlockW][int'(best_index)+i%BlockW], comp) :
            comp_mid(comp, ref_depth10);
        residual_next[comp][i] = get_comp(ref_pix[i], comp) - value;
      end
    end
  end

  always_comb begin
    for (int comp = 0; comp < Comps; comp++) begin
      shift_now[comp] = shift_of(comp, ref_qp);
    end
  end

  residuals_t               sel_residual;
  logic       [OffsetW-1:0] sel_index;
  shifts_t                  sel_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
    end else begin
      sel_valid <= admit;
    end
  end

  always_ff @(posedge clk) begin
    if (admit) begin
      sel_residual <= residual_next;
      sel_index    <= best_index;
      sel_shift    <= shift_now;
    end
  end

  // ===========================================================================
  // Quantizer stage
  // ===========================================================================

  // The reconstruction is taken from the quantizer remainder here, as
  // clamp(source - remainder), and its error as the source minus that, so
  // that the squares of the distortion stage do not wait behind a
  // subtraction. The block's slot is freed at the end of this clock.
  sch_blk_t sel_pix;
  logic     sel_depth10;
  levels_t  level_next;
  errors_t  error_next;
  sch_blk_t recon_next;

  assign release_slot = sel_valid;
  assign sel_pix      = slots[sel_slot].pix;
  assign sel_depth10  = slots[sel_slot].depth10;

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

  errors_t             q1_error;
  sch_blk_t            q1_recon;
  levels_t             q1_level;
  logic                q1_offered;
  sch_tag_t            q1_tag;
  logic      [QpW-1:0] q1_qp;
  sch_kctx_t           q1_k;
  logic                q1_depth10;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q1_valid <= 1'b0;
    end else begin
      q1_valid <= sel_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sel_valid) begin
      q1_error   <= error_next;
      q1_recon   <= recon_next;
      q1_level   <= level_next;
      q1_offered <= slots[sel_slot].above_valid;
      q1_tag     <= slots[sel_slot].tag;
      q1_qp      <= slots[sel_slot].qp;
      q1_k       <= slots[sel_slot].k;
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

  lengths_t q2_length;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q2_valid <= 1'b0;
    end else begin
      q2_valid <= q1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (q1_valid) begin
      q2_length <= length_next;
    end
  end

  // ===========================================================================
  // Distortion and cost
  // ===========================================================================

  // The pixel distortions are summed in the output stage, because the
  // squares leave no time for the sum here.
  errors_t                  q2_error;
  logic    [       QpW-1:0] q2_qp;
  logic    [PixelDistW-1:0] pixel_dist_next[BlockPixels];
  logic    [     CostW-1:0] cost_next;

  assign q2_error = q1_error;
  assign q2_qp    = q1_qp;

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

  logic [PixelDistW-1:0] q3_pixel_dist[BlockPixels];
  logic [     CostW-1:0] q3_cost;

  // The block waits here until the output register takes it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q3_valid <= 1'b0;
    end else if (q2_valid) begin
      q3_valid <= 1'b1;
    end else if (advance) begin
      q3_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (q2_valid) begin
      q3_pixel_dist <= pixel_dist_next;
      q3_cost       <= cost_next;
    end
  end

  // ===========================================================================
  // Values for the output register
  // ===========================================================================

  sch_blk_t                q3_recon;
  mapped_t                 q3_mapped;
  lengths_t                q3_length;
  logic                    q3_offered;
  logic      [OffsetW-1:0] q3_index;
  sch_tag_t                q3_tag;
  logic      [    QpW-1:0] q3_qp;
  sch_kctx_t               q3_k;

  assign q3_recon   = q1_recon;
  assign q3_mapped  = mapped_next;
  assign q3_length  = q2_length;
  assign q3_offered = q1_offered;
  assign q3_index   = sel_index;
  assign q3_tag     = q1_tag;
  assign q3_qp      = q1_qp;
  assign q3_k       = q1_k;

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

  // ===========================================================================
  // Payload hold
  // ===========================================================================

  // Code and reconstruction wait in the hold until the decision retires them.
  // The stages stop only while a finished block in q3 cannot land in the
  // output register, so a candidate waiting there for the retire of the block
  // before costs the search no clock.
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
