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
  localparam int BufferLines = 512;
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
  localparam int LookaheadBytes = 3 * LineBytes;
  localparam int LookaheadW = 8 * LookaheadBytes;
  localparam int LookaheadCountW = $clog2(LookaheadBytes + 1);

  // ---------------------------------------------------------------------------
  // Funnels
  // ---------------------------------------------------------------------------
  localparam int HdrFunnelW = HdrMaxBits + WordW;
  localparam int CompFunnelW = GroupMaxBits + WordW;
  localparam int HdrFillW = $clog2(HdrFunnelW + 1);
  localparam int CompFillW = $clog2(CompFunnelW + 1);
  localparam int ByteOffW = BudgetW - 3;

  typedef struct packed {
    logic [HdrFunnelW-1:0]       hdr_funnel;
    logic [2:0][CompFunnelW-1:0] comp_funnel;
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
    logic [QpW-1:0]          qp;
    logic [2:0][KW-1:0]      k_default;
  } frame_t;

endpackage
