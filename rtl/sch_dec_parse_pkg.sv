// =============================================================================
// sch_dec_parse_pkg.sv : parser-internal widths and context types
// =============================================================================

package sch_dec_parse_pkg;

  import sch_pkg::*;

  // ---------------------------------------------------------------------------
  // Read buffer
  // ---------------------------------------------------------------------------
  localparam int LineW = 2 * MemDataW;
  localparam int LineBytes = LineW / 8;
  localparam int BufferLines = 2048;
  localparam int BufferAddrW = $clog2(BufferLines);
  localparam int LinePtrW = BufferAddrW + 3;
  localparam int WindowShiftW = 3;
  localparam int LineByteW = $clog2(LineBytes);

  // ---------------------------------------------------------------------------
  // Lookahead and slots
  // ---------------------------------------------------------------------------
  localparam int SlotBytes = WordW / 8;
  localparam int StepSlotsMax = 7;
  localparam int SlotCountW = 3;
  localparam int HeadW = StepSlotsMax * WordW;
  localparam int LookaheadBytes = 4 * LineBytes;
  localparam int LookaheadW = 8 * LookaheadBytes;
  localparam int LookaheadCountW = $clog2(LookaheadBytes + 1);

  // ---------------------------------------------------------------------------
  // Group codes
  // ---------------------------------------------------------------------------
  localparam int GroupValues = 4;
  localparam int CodeMaxW = QCap + 2 ** KW - 1;
  localparam int CodeStarts = (GroupValues - 1) * CodeMaxW + 1;
  localparam int CodeEnds = GroupValues * CodeMaxW + 1;
  localparam int CodeSpanW = CodeStarts + CodeMaxW;
  // A corrupted 10-bit group with k of 12 or 13 parses levels of up to 16 bits
  localparam int KMax = 13;
  localparam int LevelFullW = $clog2(QCap) + KMax;
  typedef logic [LevelFullW-1:0] level_full_t;

  // Level bits above sch_val_t, passed beside the block code
  localparam int LevelHighW = LevelFullW - ValW;
  typedef logic [2:0][BlockPixels-1:0][LevelHighW-1:0] level_high_t;

  // ---------------------------------------------------------------------------
  // Funnels
  // ---------------------------------------------------------------------------
  localparam int HdrFunnelW = HdrMaxBits + WordW;
  localparam int CompFunnelW = GroupMaxBits + WordW;
  localparam int HdrFillW = $clog2(HdrFunnelW + 1);
  localparam int CompFillW = $clog2(CompFunnelW + 1);
  localparam int ByteOffW = BudgetW - 3;

  // Slots pulled by the next step, worked out when the step before consumes
  typedef struct packed {
    logic                       hdr;
    logic [2:0][1:0]            comp;
    logic [2:0][SlotCountW-1:0] first;
    logic [SlotCountW-1:0]      total;
  } grant_t;

  // A funnel still holds the bits its last step consumed, and the next step
  // drops them while it fills, so the two shifts run side by side.
  typedef struct packed {
    grant_t                      grant;
    logic [HdrFunnelW-1:0]       hdr_funnel;
    logic [2:0][CompFunnelW-1:0] comp_funnel;
    logic [HdrLenW-1:0]          hdr_drop;
    logic [2:0][GroupLenW-1:0]   comp_drop;
    logic [HdrFillW-1:0]         hdr_fill;
    logic [2:0][CompFillW-1:0]   comp_fill;
    logic [BudgetW-1:0]          bits_left;
    logic [ByteOffW-1:0]         byte_off;
    logic [LinePtrW-1:0]         base;
  } ctx_t;

  // ---------------------------------------------------------------------------
  // Per-frame constants
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    depth10;
    logic [1:0]              rate;
    logic [SliceColW-1:0]    spr;
    logic [SliceRowW-1:0]    slice_rows;
    logic [BlockColW-1:0]    blocks_full;
    logic [BlockColW-1:0]    blocks_last;
    logic [BlockRowW-1:0]    segments;
    logic [BlockNumW-1:0]    nb_full;
    logic [BlockNumW-1:0]    nb_last;
    logic [BudgetW-1:0]      budget;
    logic [BeatOffW-1:0]     slice_beats;
    logic [WindowShiftW-1:0] window_shift;
    logic [GroupLenW-1:0]    group_max;
    grant_t                  fresh_grant;
    logic [QpW-1:0]          qp;
    logic [QpW-1:0]          qp_max;
    logic [2:0][KW-1:0]      k_default;
    logic [9:0]              tail;
    logic [7:0]              block_bits;
  } frame_t;

  // ---------------------------------------------------------------------------
  // Slot assignment of the decoder model
  // ---------------------------------------------------------------------------
  function automatic logic [SlotCountW-1:0] slots_available(logic [BudgetW-1:0] bits_left);
    logic [SlotCountW-1:0] available;
    available = '0;
    for (int m = 1; m <= StepSlotsMax; m++) begin
      if (bits_left >= BudgetW'(WordW * m)) begin
        available = SlotCountW'(m);
      end
    end
    return available;
  endfunction

  // The substreams are served in the order H, Y, Co, Cg while slots last, so
  // each one gets what is left after the wants ahead of it.
  function automatic grant_t slot_grant(logic hdr_want, logic [2:0][1:0] want,
                                        logic [SlotCountW-1:0] available);
    grant_t                  grant;
    logic   [SlotCountW-1:0] ahead;
    logic   [SlotCountW-1:0] room;

    grant     = '0;
    grant.hdr = hdr_want && available != '0;
    ahead     = SlotCountW'(hdr_want);
    for (int comp = 0; comp < 3; comp++) begin
      grant.first[comp] = (ahead > available) ? available : ahead;
      room              = (available > ahead) ? available - ahead : '0;
      grant.comp[comp]  = (SlotCountW'(want[comp]) > room) ? room[1:0] : want[comp];
      ahead             = ahead + SlotCountW'(want[comp]);
    end
    grant.total = (ahead > available) ? available : ahead;
    return grant;
  endfunction

endpackage
