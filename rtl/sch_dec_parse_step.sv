// =============================================================================
// sch_dec_parse_step.sv : slot pulls, funnels and parse of one step
// =============================================================================

module sch_dec_parse_step
  import sch_pkg::*;
  import sch_dec_parse_pkg::*;
(
    input  ctx_t                                           ctx,
    // the frame set is shared, so each unit reads only part of it
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t                                         frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [                1:0]                step,
    input  sch_mode_e                                      block_mode,
    input  logic                                           block_two,
    input  logic      [          HeadW-1:0]                head,
    input  logic      [LookaheadCountW-1:0]                head_bytes,
    output ctx_t                                           ctx_next,
    output logic      [     SlotCountW-1:0]                slots,
    output logic                                           slots_ready,
    output logic                                           overrun,
    output sch_mode_e                                      hdr_mode,
    output logic                                           hdr_two,
    output logic      [               15:0]                hdr_map,
    output logic      [                4:0]                hdr_offset,
    output logic      [        HdrLenW-1:0]                hdr_length,
    output sch_val_t  [                2:0][          3:0] values,
    output logic      [                2:0][GroupLenW-1:0] lengths,
    output logic      [                2:0][       KW-1:0] k_used
);

  localparam int DoubleWordW = 2 * WordW;

  // ===========================================================================
  // Slot assignment of the decoder model
  // ===========================================================================

  logic [SlotCountW-1:0] available;
  logic [SlotCountW-1:0] hdr_grant;
  logic [2:0][1:0] comp_grant;
  logic [2:0][SlotCountW-1:0] comp_first;

  always_comb begin
    logic [SlotCountW-1:0] left;
    logic [           1:0] want;

    available = '0;
    for (int m = 1; m <= StepSlotsMax; m++) begin
      if (ctx.bits_left >= BudgetW'(WordW * m)) begin
        available = SlotCountW'(m);
      end
    end

    left = available;
    hdr_grant = '0;
    if (step == 2'd0 && ctx.hdr_fill < HdrFillW'(HdrMaxBits) && left != '0) begin
      hdr_grant = SlotCountW'(1);
    end
    left = left - hdr_grant;

    for (int comp = 0; comp < 3; comp++) begin
      comp_first[comp] = available - left;
      if (ctx.comp_fill[comp] < CompFillW'(frame.group_max) - CompFillW'(WordW)) begin
        want = 2'd2;
      end else if (ctx.comp_fill[comp] < CompFillW'(frame.group_max)) begin
        want = 2'd1;
      end else begin
        want = 2'd0;
      end
      comp_grant[comp] = (SlotCountW'(want) > left) ? left[1:0] : want;
      left = left - SlotCountW'(comp_grant[comp]);
    end

    slots = available - left;
  end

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

    hdr_funnel = ctx.hdr_funnel;
    hdr_fill   = ctx.hdr_fill;
    if (hdr_grant != '0) begin
      hdr_funnel = hdr_funnel | (HdrFunnelW'(head[WordW-1:0]) << ctx.hdr_fill);
      hdr_fill   = hdr_fill + HdrFillW'(WordW);
    end

    for (int comp = 0; comp < 3; comp++) begin
      pair = DoubleWordW'(head >> (WordW * 32'(comp_first[comp])));
      case (comp_grant[comp])
        2'd0: pair = '0;
        2'd1: pair[DoubleWordW-1:WordW] = '0;
        default: ;
      endcase
      comp_funnel[comp] = ctx.comp_funnel[comp] | (CompFunnelW'(pair) << ctx.comp_fill[comp]);
      comp_fill[comp]   = ctx.comp_fill[comp] + CompFillW'(32'(comp_grant[comp]) * WordW);
    end
  end

  // ===========================================================================
  // Field parse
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

  for (genvar comp = 0; comp < 3; comp++) begin : g_group
    sch_dec_parse_group #(
        .COMP(comp)
    ) u_group (
        .bits   (comp_funnel[comp][GroupMaxBits-1:0]),
        .mode   (mode),
        .two    (two),
        .step   (step),
        .depth10(frame.depth10),
        .rate   (frame.rate),
        .k      (frame.k_default[comp]),
        .values (values[comp]),
        .length (lengths[comp]),
        .k_used (k_used[comp])
    );
  end

  // ===========================================================================
  // Consume
  // ===========================================================================

  logic [HdrLenW-1:0] hdr_used;
  logic [        3:0] short;

  assign hdr_used = (step == 2'd0) ? hdr_length : '0;

  // A short substream reads zeros past its fill, so it empties and the step
  // still completes.
  always_comb begin
    ctx_next = ctx;

    short[0] = HdrFillW'(hdr_used) > hdr_fill;
    ctx_next.hdr_funnel = hdr_funnel >> hdr_used;
    ctx_next.hdr_fill = short[0] ? '0 : hdr_fill - HdrFillW'(hdr_used);

    for (int comp = 0; comp < 3; comp++) begin
      short[comp+1] = CompFillW'(lengths[comp]) > comp_fill[comp];
      ctx_next.comp_funnel[comp] = comp_funnel[comp] >> lengths[comp];
      ctx_next.comp_fill[comp] = short[comp+1] ? '0 : comp_fill[comp] - CompFillW'(lengths[comp]);
    end

    ctx_next.bits_left = ctx.bits_left - BudgetW'(32'(slots) * WordW);
    ctx_next.byte_off  = ctx.byte_off + ByteOffW'(32'(slots) * SlotBytes);
  end

  assign overrun = |short;

endmodule
