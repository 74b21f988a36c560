// =============================================================================
// sch_mux_pkg.sv : widths, records and slot geometry of the mux
// =============================================================================

package sch_mux_pkg;

  import sch_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // NS = floor(B / 48) stays below 2^(BudgetW - 5), since 48 > 32.
  localparam int SlotW = BudgetW - 5;
  localparam int LineSlotW = 3;
  localparam int LineW = SlotW - LineSlotW;
  localparam int SlotsPerLine = 2 ** LineSlotW;
  localparam int BeatsPerLine = 3;
  localparam int LinePartW = 2;
  localparam int SubCount = 4;
  localparam int CompCount = 3;
  localparam int BurstBeats = 16;
  localparam int BurstCountW = 5;

  // Waiting slots per substream are bounded by (S_s + 47) / 48 + 1.
  localparam int HdrQueueDepth = (HdrMaxBits + WordW - 1) / WordW + 1;
  localparam int CompQueueDepth = (GroupMaxBits + WordW - 1) / WordW + 1;
  localparam int QueueCountW = 2;

  // A component step completes up to two words, so every port of the write
  // combiner places two words a clock to keep up with one step a clock. The
  // combiner is written for exactly two.
  localparam int PortWords = 2;

  localparam int FillW = 8;
  localparam int PartialW = WordW - 1;
  localparam int PartialCountW = 6;
  localparam int HdrStep = HdrMaxBits;

  // ---------------------------------------------------------------------------
  // Per-slice contexts
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SubCount-1:0][FillW-1:0] fill;
    logic [SlotW-1:0]               next;
    logic [BudgetW-1:0]             room;
  } sch_mux_slot_context_t;

  typedef struct packed {
    logic [PartialW-1:0]                 partial;
    logic [PartialCountW-1:0]            partial_bits;
    logic [HdrQueueDepth-1:0][SlotW-1:0] waiting_slots;
    logic [QueueCountW-1:0]              waiting;
  } sch_mux_hdr_context_t;

  typedef struct packed {
    logic [PartialW-1:0]                  partial;
    logic [PartialCountW-1:0]             partial_bits;
    logic [CompQueueDepth-1:0][SlotW-1:0] waiting_slots;
    logic [QueueCountW-1:0]               waiting;
  } sch_mux_comp_context_t;

  typedef struct packed {
    sch_mux_slot_context_t                 slots;
    sch_mux_hdr_context_t                  hdr;
    sch_mux_comp_context_t [CompCount-1:0] comp;
  } sch_mux_context_t;

  function automatic int funnel_context_bits(int depth);
    return PartialW + PartialCountW + depth * SlotW + QueueCountW;
  endfunction

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  // A segment start carries the restart slot and whether it opens a slice
  // row, a segment end the next slot.
  typedef struct packed {
    logic                 last;
    logic [SliceIdxW-1:0] slice;
    logic [SliceRowW-1:0] row;
    logic [SlotW-1:0]     slot;
    logic                 row_first;
    logic                 slice_last;
    logic                 row_last;
    logic                 frame_last;
  } sch_mux_seg_t;

  // An item of a word queue carries one word with its slot. The last item of
  // a segment is marked, and a segment end without a word pushes an item
  // without one.
  typedef struct packed {
    logic             last;
    logic             has_word;
    logic [SlotW-1:0] slot;
    logic [WordW-1:0] word;
  } sch_mux_item_t;

  typedef enum logic [1:0] {
    ZeroFill     = 2'd0,
    ZeroRowEnd   = 2'd1,
    ZeroFrameEnd = 2'd2
  } sch_mux_zero_kind_e;

  // A fill runs from its first beat to the end of the slice region.
  typedef struct packed {
    sch_mux_zero_kind_e   kind;
    logic [SliceIdxW-1:0] slice;
    logic [SliceRowW-1:0] row;
    logic [BeatOffW-1:0]  beat;
  } sch_mux_zero_t;

  typedef struct packed {
    sch_wr_cmd_e          kind;
    logic [SliceIdxW-1:0] slice;
    logic [SliceRowW-1:0] row;
    logic [BeatOffW-1:0]  beat;
    logic [BurstLenW-1:0] len;
  } sch_mux_cmd_t;

  typedef struct packed {
    logic                last;
    logic [MemStrbW-1:0] strb;
    logic [MemDataW-1:0] data;
  } sch_mux_beat_t;

  // ---------------------------------------------------------------------------
  // Slot geometry
  // ---------------------------------------------------------------------------
  // Eight slots fill exactly three beats. Slot j of a line starts at byte 6j.
  function automatic logic [LinePartW-1:0] slot_first_part(logic [LineSlotW-1:0] j);
    case (j)
      3'd0, 3'd1, 3'd2: return 2'd0;
      3'd3, 3'd4, 3'd5: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  function automatic logic [LinePartW-1:0] slot_last_part(logic [LineSlotW-1:0] j);
    case (j)
      3'd0, 3'd1: return 2'd0;
      3'd2, 3'd3, 3'd4: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  // First beat of the line that holds no byte below slot j
  function automatic logic [LinePartW-1:0] slot_clear_part(logic [LineSlotW-1:0] j);
    case (j)
      3'd0: return 2'd0;
      3'd1, 3'd2: return 2'd1;
      3'd3, 3'd4, 3'd5: return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  // Byte of slot j inside its first beat
  function automatic logic [3:0] slot_byte(logic [LineSlotW-1:0] j);
    case (j)
      3'd0: return 4'd0;
      3'd1: return 4'd6;
      3'd2: return 4'd12;
      3'd3: return 4'd2;
      3'd4: return 4'd8;
      3'd5: return 4'd14;
      3'd6: return 4'd4;
      default: return 4'd10;
    endcase
  endfunction

  function automatic logic [BeatOffW-1:0] line_beat(logic [LineW-1:0] line);
    return (BeatOffW'(line) << 1) + BeatOffW'(line);
  endfunction

  function automatic logic [LineW-1:0] slot_line(logic [SlotW-1:0] slot);
    return LineW'(slot >> LineSlotW);
  endfunction

  function automatic logic [BeatOffW-1:0] slot_first_beat(logic [SlotW-1:0] slot);
    return line_beat(slot_line(slot)) + BeatOffW'(slot_first_part(slot[LineSlotW-1:0]));
  endfunction

  function automatic logic [BeatOffW-1:0] slot_last_beat(logic [SlotW-1:0] slot);
    return line_beat(slot_line(slot)) + BeatOffW'(slot_last_part(slot[LineSlotW-1:0]));
  endfunction

  function automatic logic [BeatOffW-1:0] slot_clear_beat(logic [SlotW-1:0] slot);
    return line_beat(slot_line(slot)) + BeatOffW'(slot_clear_part(slot[LineSlotW-1:0]));
  endfunction

endpackage
