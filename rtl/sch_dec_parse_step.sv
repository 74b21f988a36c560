// =============================================================================
// sch_dec_parse_step.sv : slot pulls, funnels and code lengths of one step
// =============================================================================

module sch_dec_parse_step
  import sch_pkg::*;
  import sch_dec_parse_pkg::*;
(
    input  ctx_t                                                             ctx,
    // the frame set is shared, so each unit reads only part of it
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t                                                           frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [                1:0]                                  step,
    input  logic      [                2:0][          KW-1:0]                k,
    input  sch_mode_e                                                        block_mode,
    input  logic                                                             block_two,
    input  logic      [          HeadW-1:0]                                  head,
    input  logic      [LookaheadCountW-1:0]                                  head_bytes,
    output ctx_t                                                             ctx_next,
    output logic      [     SlotCountW-1:0]                                  slots,
    output logic                                                             slots_ready,
    output logic                                                             overrun,
    output sch_mode_e                                                        hdr_mode,
    output logic                                                             hdr_two,
    output logic      [               15:0]                                  hdr_map,
    output logic      [                4:0]                                  hdr_offset,
    output logic      [        HdrLenW-1:0]                                  hdr_length,
    output logic      [                2:0][GroupMaxBits-1:0]                group_bits,
    output logic      [                2:0][ GroupValues-1:0][GroupLenW-1:0] starts,
    output logic      [                2:0][   GroupLenW-1:0]                lengths
);

  localparam int DoubleWordW = 2 * WordW;

  // ===========================================================================
  // Slot pulls, set up by the step before
  // ===========================================================================

  assign slots       = ctx.grant.total;
  assign slots_ready = head_bytes >= LookaheadCountW'(SlotBytes * slots);

  // ===========================================================================
  // Funnel fill
  // ===========================================================================

  logic [HdrFunnelW-1:0] hdr_funnel;
  logic [HdrFillW-1:0] hdr_fill;
  logic [2:0][CompFunnelW-1:0] comp_funnel;
  logic [2:0][CompFillW-1:0] comp_fill;

  always_comb begin
    logic [DoubleWordW-1:0] pair;

    hdr_funnel = ctx.hdr_funnel >> ctx.hdr_drop;
    hdr_fill   = ctx.hdr_fill;
    if (ctx.grant.hdr) begin
      hdr_funnel = hdr_funnel | (HdrFunnelW'(head[WordW-1:0]) << ctx.hdr_fill);
      hdr_fill   = hdr_fill + HdrFillW'(WordW);
    end

    for (int comp = 0; comp < 3; comp++) begin
      pair = DoubleWordW'(head >> (WordW * 32'(ctx.grant.first[comp])));
      case (ctx.grant.comp[comp])
        2'd0: pair = '0;
        2'd1: pair[DoubleWordW-1:WordW] = '0;
        default: ;
      endcase
      comp_funnel[comp] = (ctx.comp_funnel[comp] >> ctx.comp_drop[comp])
                        | (CompFunnelW'(pair) << ctx.comp_fill[comp]);
      comp_fill[comp] = ctx.comp_fill[comp] + CompFillW'(32'(ctx.grant.comp[comp]) * WordW);
      group_bits[comp] = comp_funnel[comp][GroupMaxBits-1:0];
    end
  end

  // ===========================================================================
  // Header
  // ===========================================================================

  sch_mode_e mode;
  logic      two;

  sch_dec_parse_header u_header (
      .bits  (hdr_funnel[HdrMaxBits-1:0]),
      .mode  (hdr_mode),
      .two   (hdr_two),
      .map   (hdr_map),
      .offset(hdr_offset),
      .length(hdr_length)
  );

  assign mode = (step == 2'd0) ? hdr_mode : block_mode;
  assign two  = (step == 2'd0) ? hdr_two : block_two;

  // ===========================================================================
  // Golomb-Rice code starts
  // ===========================================================================

  // PositionBit[b] marks the positions whose number has bit b set
  function automatic logic [GroupLenW-1:0][CodeEnds-1:0] position_bits();
    logic [GroupLenW-1:0][CodeEnds-1:0] marks;
    for (int b = 0; b < GroupLenW; b++) begin
      for (int q = 0; q < CodeEnds; q++) begin
        marks[b][q] = 1'((q >> b) & 1);
      end
    end
    return marks;
  endfunction

  localparam logic [GroupLenW-1:0][CodeEnds-1:0] PositionBit = position_bits();

  // code_hop[comp][d][o]: a code of comp that opens with o ones (QCap for the
  // escape) is d bits long
  logic [2:0][CodeMaxW:1][QCap:0] code_hop;

  always_comb begin
    int unsigned code_length;
    for (int comp = 0; comp < 3; comp++) begin
      for (int o = 0; o <= QCap; o++) begin
        code_length = (o < QCap) ? o + 1 + 32'(k[comp]) : QCap + (frame.depth10 ? 14 : 12);
        for (int d = 1; d <= CodeMaxW; d++) begin
          code_hop[comp][d][o] = code_length == d;
        end
      end
    end
  end

  logic [2:0][GroupLenW-1:0] rice_length;
  logic [2:0][ CodeEnds-1:0] rice_end;

  // The starts of the four codes follow each other as one-hot vectors, so each
  // code costs an AND-OR instead of a shift and an add.
  for (genvar comp = 0; comp < 3; comp++) begin : g_starts
    logic [CodeSpanW-1:0]                 span;
    logic [       QCap:0][CodeStarts-1:0] run;
    logic [   CodeMaxW:1][CodeStarts-1:0] hop;
    logic [GroupValues:0][  CodeEnds-1:0] reach;

    assign span = CodeSpanW'(group_bits[comp]);

    // run[o][p]: the code at p opens with o ones; hop[d][p]: it is d bits long
    always_comb begin
      logic [CodeStarts-1:0] prefix;
      prefix = '1;
      for (int o = 0; o <= QCap; o++) begin
        if (o < QCap) begin
          run[o] = prefix & ~CodeStarts'(span >> o);
          prefix = prefix & CodeStarts'(span >> o);
        end else begin
          run[o] = prefix;
        end
      end
      for (int d = 1; d <= CodeMaxW; d++) begin
        hop[d] = '0;
        for (int o = 0; o <= QCap; o++) begin
          hop[d] = hop[d] | (run[o] & {CodeStarts{code_hop[comp][d][o]}});
        end
      end
    end

    always_comb begin
      reach       = '0;
      reach[0][0] = 1'b1;
      for (int v = 0; v < GroupValues; v++) begin
        for (int d = 1; d <= CodeMaxW; d++) begin
          reach[v+1] = reach[v+1] | (CodeEnds'(reach[v][CodeStarts-1:0] & hop[d]) << d);
        end
      end
    end

    always_comb begin
      for (int b = 0; b < GroupLenW; b++) begin
        for (int v = 0; v < GroupValues; v++) begin
          starts[comp][v][b] = |(reach[v] & PositionBit[b]);
        end
        rice_length[comp][b] = |(reach[GroupValues] & PositionBit[b]);
      end
      rice_end[comp] = reach[GroupValues];
    end
  end

  // ===========================================================================
  // Group lengths
  // ===========================================================================

  logic                      rice;
  logic [2:0][GroupLenW-1:0] fixed_length;

  assign rice = mode != ModeMid && mode != ModeTwo;

  always_comb begin
    logic [GroupLenW-1:0] width;
    logic [GroupLenW-1:0] mid_width;
    for (int comp = 0; comp < 3; comp++) begin
      width     = GroupLenW'(comp_width(comp, frame.depth10));
      mid_width = GroupLenW'(mid_bits(comp, 32'(frame.rate)));
      if (mode == ModeMid) begin
        fixed_length[comp] = mid_width << 2;
      end else if (step != 2'd0) begin
        fixed_length[comp] = '0;
      end else begin
        fixed_length[comp] = two ? width << 1 : width;
      end
      lengths[comp] = rice ? rice_length[comp] : fixed_length[comp];
    end
  end

  // ===========================================================================
  // Consume
  // ===========================================================================

  logic [  HdrLenW-1:0]      hdr_used;
  logic                      hdr_want_next;
  logic [          3:0]      short;
  logic [CompFillW-1:0]      pair_mark;
  logic [CompFillW-1:0]      word_mark;
  logic [          2:0][1:0] want_next;

  assign hdr_used  = (step == 2'd0) ? hdr_length : '0;
  assign pair_mark = CompFillW'(frame.group_max) - CompFillW'(WordW);
  assign word_mark = CompFillW'(frame.group_max);

  // The next pulls test the lengths against marks taken from the fill before
  // the consume, and a Golomb-Rice group tests its one-hot end directly, which
  // keeps the subtract and the encode off the end of the step.
  always_comb begin
    logic [CompFillW-1:0] pair_limit;
    logic [CompFillW-1:0] word_limit;
    logic [ CodeEnds-1:0] past_pair;
    logic [ CodeEnds-1:0] past_word;
    logic                 over_pair;
    logic                 over_word;
    for (int comp = 0; comp < 3; comp++) begin
      pair_limit = comp_fill[comp] - pair_mark;
      word_limit = comp_fill[comp] - word_mark;
      past_pair  = ({CodeEnds{1'b1}} << pair_limit) << 1;
      past_word  = ({CodeEnds{1'b1}} << word_limit) << 1;
      if (rice) begin
        over_pair = |(rice_end[comp] & past_pair);
        over_word = |(rice_end[comp] & past_word);
      end else begin
        over_pair = CompFillW'(fixed_length[comp]) > pair_limit;
        over_word = CompFillW'(fixed_length[comp]) > word_limit;
      end
      want_next[comp] = (comp_fill[comp] < pair_mark || over_pair) ? 2'd2
                      : (comp_fill[comp] < word_mark || over_word) ? 2'd1 : 2'd0;
    end
  end

  // A short substream reads zeros past its fill, so it empties and the step
  // still completes.
  always_comb begin
    ctx_next = ctx;

    short[0] = HdrFillW'(hdr_used) > hdr_fill;
    ctx_next.hdr_funnel = hdr_funnel;
    ctx_next.hdr_drop = hdr_used;
    ctx_next.hdr_fill = short[0] ? '0 : hdr_fill - HdrFillW'(hdr_used);

    for (int comp = 0; comp < 3; comp++) begin
      short[comp+1] = CompFillW'(lengths[comp]) > comp_fill[comp];
      ctx_next.comp_funnel[comp] = comp_funnel[comp];
      ctx_next.comp_drop[comp] = lengths[comp];
      ctx_next.comp_fill[comp] = short[comp+1] ? '0 : comp_fill[comp] - CompFillW'(lengths[comp]);
    end

    ctx_next.bits_left = ctx.bits_left - BudgetW'(32'(slots) * WordW);
    ctx_next.byte_off = ctx.byte_off + ByteOffW'(32'(slots) * SlotBytes);

    // step 3 takes nothing from the header substream
    hdr_want_next = step == 2'd3 && hdr_fill < HdrFillW'(HdrMaxBits);
    ctx_next.grant = slot_grant(hdr_want_next, want_next, slots_available(ctx_next.bits_left));
  end

  assign overrun = |short;

endmodule
