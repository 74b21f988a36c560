// =============================================================================
// sch_ev_mp.sv : midpoint and flat or two-color candidates
// =============================================================================

module sch_ev_mp
  import sch_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter int HOLD_DEPTH    = 2
) (
    input logic           clk,
    input logic           rst_n,
          sch_blk_if.dst  blk,
          sch_cfg_if.dst  cfg,
          sch_cand_if.src mid,
          sch_cand_if.src two
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int Rates = 3;
  localparam int Comps = 3;
  localparam int Groups = 4;
  localparam int GroupPixels = BlockPixels / Groups;
  localparam int RateW = 2;

  localparam int MidHeaderBits = 3;
  localparam int FlatHeaderBits = 4;
  localparam int TwoHeaderBits = FlatHeaderBits + BlockPixels;

  // bits dropped from a sample's unsigned form
  function automatic int unsigned drop_bits(int comp, int unsigned rate);
    return comp_width(comp, rate == 2) - mid_bits(comp, rate);
  endfunction

  function automatic int unsigned largest_drop(int comp);
    int unsigned largest;
    largest = 0;
    for (int unsigned rate = 0; rate < Rates; rate++) begin
      if (drop_bits(comp, rate) > largest) begin
        largest = drop_bits(comp, rate);
      end
    end
    return largest;
  endfunction

  // An error is at most half a step, 2^(drop - 1), in magnitude.
  function automatic longint unsigned largest_pixel_dist();
    longint unsigned error_y;
    longint unsigned error_co;
    longint unsigned error_cg;
    error_y  = 64'd1 << (largest_drop(0) - 1);
    error_co = 64'd1 << (largest_drop(1) - 1);
    error_cg = 64'd1 << (largest_drop(2) - 1);
    return DistWeightY * error_y * error_y + DistWeightCo * error_co * error_co +
        DistWeightCg * error_cg * error_cg;
  endfunction

  localparam int PixelDistW = $clog2(largest_pixel_dist() + 1);
  localparam int GroupDistW = PixelDistW + $clog2(BlockPixels);

  typedef logic signed [CW-1:0] error_t;
  typedef logic [PixelDistW-1:0] pixel_dist_t;

  // ===========================================================================
  // Midpoint arithmetic
  // ===========================================================================

  // Kept bits, reconstruction and error of one sample at one rate. The error
  // is taken as source minus reconstruction, and only its square is used.
  function automatic logic [CW-1:0] mid_code(sch_ycc_t px, int comp, int unsigned rate);
    return to_unsigned(px, comp, rate == 2) >> drop_bits(comp, rate);
  endfunction

  function automatic error_t mid_error(sch_ycc_t px, int comp, int unsigned rate);
    logic [CW-1:0] kept_low;
    logic [CW-1:0] half;
    half     = CW'(1) << (drop_bits(comp, rate) - 1);
    kept_low = to_unsigned(px, comp, rate == 2) & ((CW'(1) << drop_bits(comp, rate)) - 1'b1);
    return $signed(kept_low - half);
  endfunction

  function automatic sch_ycc_t mid_recon(sch_ycc_t px, int unsigned rate);
    sch_ycc_t          out;
    logic     [CW-1:0] level;
    out = px;
    for (int comp = 0; comp < Comps; comp++) begin
      level = (mid_code(px, comp, rate) << drop_bits(comp, rate)) |
          (CW'(1) << (drop_bits(comp, rate) - 1));
      out = from_unsigned(out, comp, level, rate == 2);
    end
    return out;
  endfunction

  function automatic pixel_dist_t pixel_dist(error_t error_y, error_t error_co, error_t error_cg);
    return pixel_dist_t'(DistWeightY * error_y * error_y + DistWeightCo * error_co * error_co +
                         DistWeightCg * error_cg * error_cg);
  endfunction

  // ===========================================================================
  // Input and distortion
  // ===========================================================================

  // A block stays four clocks in the input register, while its distortion
  // is summed one group of four pixels a clock. The pixels rotate by one
  // group a clock, so that the group always sits in pixels 0 to 3 and no
  // phase mux stands in front of the squares. In the last phase one more
  // rotation, which is only wiring, gives the block in its own order.
  localparam int PhaseW = $clog2(Groups);

  typedef logic [GroupDistW-1:0] dist_t;

  logic                  depth10;
  logic     [ RateW-1:0] rate_now;

  logic                  in_valid;
  sch_blk_t              in_pix;
  sch_blk_t              block_now;
  sch_tag_t              in_tag;
  logic     [   QpW-1:0] in_qp;
  logic                  in_offered;
  logic     [ RateW-1:0] in_rate;
  logic     [PhaseW-1:0] phase;
  logic                  last_phase;

  dist_t                 group_dist;
  dist_t                 dist_acc;
  dist_t                 dist_total;

  logic                  out_free;
  logic                  out_load;
  logic                  in_load;
  logic                  in_fill;

  typedef struct packed {
    sch_blk_t         pix;
    sch_tag_t         tag;
    logic [QpW-1:0]   qp;
    logic             offered;
    logic [RateW-1:0] rate;
  } entry_t;

  entry_t entry_in;
  entry_t entry_out;
  logic   entry_valid;

  assign depth10  = SCH_HAS_10BIT && cfg.fmt.depth10;
  assign rate_now = RateW'(rate_index(depth10, cfg.fmt.bpp));
  assign entry_in = '{pix: blk.pix, tag: blk.tag, qp: blk.qp, offered: blk.two, rate: rate_now};

  // The skid register takes the next block whenever it is empty, so that a
  // block in progress or a waiting candidate does not hold the neighbourhood
  // store's fork.
  sch_skid #(
      .WIDTH($bits(entry_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (blk.valid),
      .in_ready (blk.ready),
      .in_data  (entry_in),
      .out_valid(entry_valid),
      .out_ready(in_load),
      .out_data (entry_out)
  );

  assign last_phase = phase == PhaseW'(Groups - 1);
  assign out_load = in_valid && last_phase && out_free;
  assign in_load = !in_valid || out_load;
  assign in_fill = in_load && entry_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      phase    <= '0;
    end else if (in_load) begin
      in_valid <= in_fill;
      phase    <= '0;
    end else if (!last_phase) begin
      phase <= phase + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_fill) begin
      in_pix <= entry_out.pix;
    end else if (in_valid && !last_phase) begin
      for (int i = 0; i < BlockPixels; i++) begin
        in_pix[i] <= in_pix[(i+GroupPixels)%BlockPixels];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < BlockPixels; i++) begin
      block_now[i] = in_pix[(i+GroupPixels)%BlockPixels];
    end
  end

  always_ff @(posedge clk) begin
    if (in_fill) begin
      in_tag     <= entry_out.tag;
      in_qp      <= entry_out.qp;
      in_offered <= entry_out.offered;
      in_rate    <= entry_out.rate;
    end
  end

  // The rate only moves the split between kept and dropped bits, so the
  // errors are selected first and squared once.
  always_comb begin
    group_dist = '0;
    for (int k = 0; k < GroupPixels; k++) begin
      sch_ycc_t px;
      error_t   error[Comps];
      px = in_pix[k];
      for (int comp = 0; comp < Comps; comp++) begin
        case (in_rate)
          RateW'(0): error[comp] = mid_error(px, comp, 0);
          RateW'(1): error[comp] = mid_error(px, comp, 1);
          default:   error[comp] = mid_error(px, comp, 2);
        endcase
      end
      group_dist = group_dist + dist_t'(pixel_dist(error[0], error[1], error[2]));
    end
  end

  assign dist_total = dist_acc + group_dist;

  // the last group is added on the way out
  always_ff @(posedge clk) begin
    if (in_valid && !last_phase) begin
      dist_acc <= (phase == '0) ? group_dist : dist_total;
    end
  end

  // ===========================================================================
  // Colors
  // ===========================================================================

  logic two_now;

  // Color 1 is the first pixel that differs from color 0 (pixel 0).
  function automatic logic [BlockPixels-1:0] differs_first(sch_blk_t pix);
    logic [BlockPixels-1:0] differs;
    for (int i = 0; i < BlockPixels; i++) begin
      differs[i] = pix[i] != pix[0];
    end
    return differs;
  endfunction

  function automatic sch_ycc_t second_of(sch_blk_t pix);
    logic     [BlockPixels-1:0] differs;
    sch_ycc_t                   second;
    differs = differs_first(pix);
    second  = pix[0];
    for (int i = BlockPixels - 1; i >= 0; i--) begin
      if (differs[i]) begin
        second = pix[i];
      end
    end
    return second;
  endfunction

  function automatic logic [BlockPixels-1:0] map_of(sch_blk_t pix);
    logic     [BlockPixels-1:0] differs;
    sch_ycc_t                   second;
    logic     [BlockPixels-1:0] map;
    differs = differs_first(pix);
    second  = second_of(pix);
    for (int i = 0; i < BlockPixels; i++) begin
      map[i] = differs[i] && pix[i] == second;
    end
    return map;
  endfunction

  assign two_now = |differs_first(block_now);

  // ===========================================================================
  // Output register and hold
  // ===========================================================================

  // The output register offers both scores at once. Its pixels, rate and
  // two-color flag move into the hold once both scores are taken, and wait
  // there until the decision retires the block, which it does for both
  // candidates in one clock. The codes and reconstructions are formed from
  // the head of the hold, the map and second color included, because those
  // follow from the pixels.
  typedef struct packed {
    sch_blk_t         pix;
    logic [RateW-1:0] rate;
    logic             two;
  } held_t;

  sch_blk_t             out_pix;
  sch_tag_t             out_tag;
  logic     [  QpW-1:0] out_qp;
  logic                 out_offered;
  logic     [RateW-1:0] out_rate;
  dist_t                out_dist;
  logic                 out_two;
  logic                 out_valid;
  logic                 out_ready;
  held_t                head;

  assign out_free = out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_ready) begin
      out_valid <= out_load;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_pix     <= block_now;
      out_tag     <= in_tag;
      out_qp      <= in_qp;
      out_offered <= in_offered;
      out_rate    <= in_rate;
      out_dist    <= dist_total;
      out_two     <= two_now;
    end
  end

  // The decision retires both candidates of a block in one clock, so the
  // midpoint retire stands for both.
  sch_cand_hold #(
      .WIDTH ($bits(held_t)),
      .DEPTH (HOLD_DEPTH),
      .SCORES(2)
  ) u_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (out_valid),
      .in_ready   (out_ready),
      .in_data    ({out_pix, out_rate, out_two}),
      .score_valid({two.valid, mid.valid}),
      .score_ready({two.ready, mid.ready}),
      .out_data   (head),
      .retire     (mid.retire)
  );

  // ===========================================================================
  // Midpoint candidate
  // ===========================================================================

  function automatic sch_code_t mid_code_of(sch_blk_t pix, logic [RateW-1:0] rate);
    sch_code_t by_rate[Rates];
    for (int unsigned r = 0; r < Rates; r++) begin
      by_rate[r]         = '0;
      by_rate[r].mode    = ModeMid;
      by_rate[r].hdr_len = HdrLenW'(MidHeaderBits);
      for (int comp = 0; comp < Comps; comp++) begin
        for (int g = 0; g < Groups; g++) begin
          by_rate[r].comp[comp].len[g] = GroupLenW'(GroupPixels * mid_bits(comp, r));
        end
        for (int i = 0; i < BlockPixels; i++) begin
          by_rate[r].comp[comp].val[i] = ValW'(mid_code(pix[i], comp, r));
        end
      end
    end
    case (rate)
      RateW'(0): return by_rate[0];
      RateW'(1): return by_rate[1];
      default:   return by_rate[2];
    endcase
  endfunction

  function automatic sch_blk_t mid_recon_of(sch_blk_t pix, logic [RateW-1:0] rate);
    sch_blk_t by_rate[Rates];
    for (int unsigned r = 0; r < Rates; r++) begin
      for (int i = 0; i < BlockPixels; i++) begin
        by_rate[r][i] = mid_recon(pix[i], r);
      end
    end
    case (rate)
      RateW'(0): return by_rate[0];
      RateW'(1): return by_rate[1];
      default:   return by_rate[2];
    endcase
  endfunction

  // Codes of the output register, seen only by the checker
  sch_code_t mid_code_out;
  sch_blk_t  mid_recon_out;

  assign mid_code_out   = mid_code_of(out_pix, out_rate);
  assign mid_recon_out  = mid_recon_of(out_pix, out_rate);

  assign mid.tag        = out_tag;
  assign mid.qp         = out_qp;
  assign mid.offered    = 1'b1;
  assign mid.distortion = DistW'(out_dist);
  assign mid.cost       = CostW'(mid_cost(out_rate));
  assign mid.code       = mid_code_of(head.pix, head.rate);
  assign mid.recon      = mid_recon_of(head.pix, head.rate);

  // ===========================================================================
  // Flat or two-color candidate
  // ===========================================================================

  function automatic sch_code_t two_code_of(held_t held);
    sch_code_t code_value;
    logic      depth10_held;
    sch_ycc_t  second;
    depth10_held       = held.rate == RateW'(2);
    second             = second_of(held.pix);
    code_value         = '0;
    code_value.mode    = ModeTwo;
    code_value.two     = held.two;
    code_value.map     = map_of(held.pix);
    code_value.hdr_len = HdrLenW'(held.two ? TwoHeaderBits : FlatHeaderBits);
    for (int comp = 0; comp < Comps; comp++) begin
      code_value.comp[comp].val[0] = ValW'(to_unsigned(held.pix[0], comp, depth10_held));
      if (held.two) begin
        code_value.comp[comp].val[1] = ValW'(to_unsigned(second, comp, depth10_held));
      end
      code_value.comp[comp].len[0] =
          GroupLenW'((held.two ? 2 : 1) * comp_width(comp, depth10_held));
    end
    return code_value;
  endfunction

  // Code of the output register, seen only by the checker
  sch_code_t two_code_out;

  assign two_code_out   = two_code_of({out_pix, out_rate, out_two});

  assign two.tag        = out_tag;
  assign two.qp         = out_qp;
  assign two.offered    = out_offered;
  assign two.distortion = '0;
  assign two.cost       = CostW'(two_cost(out_rate == RateW'(2), out_two));
  assign two.code       = two_code_of(head);
  assign two.recon      = head.pix;

endmodule
