// =============================================================================
// sch_mux_funnel.sv : per-slice word funnel and waiting slots
// =============================================================================

module sch_mux_funnel
  import sch_pkg::*;
  import sch_mux_pkg::*;
#(
    parameter int CHUNK_BITS   = GroupMaxBits,
    parameter int LENGTH_WIDTH = GroupLenW,
    parameter int QUEUE_DEPTH  = CompQueueDepth
) (
    input  logic [funnel_context_bits(QUEUE_DEPTH)-1:0]            held_context,
    output logic [funnel_context_bits(QUEUE_DEPTH)-1:0]            next_context,
    input  logic                                                   slice_start,
    input  logic                                                   slice_end,
    input  logic [                      CHUNK_BITS-1:0]            chunk,
    input  logic [                    LENGTH_WIDTH-1:0]            length,
    input  logic [                                 1:0]            grant,
    input  logic [                           SlotW-1:0]            first_slot,
    output logic                                                   oldest_valid,
    output logic [                           SlotW-1:0]            oldest_slot,
    output logic [                     QueueCountW-1:0]            word_count,
    output logic [                     QUEUE_DEPTH-1:0][WordW-1:0] words,
    output logic [                     QUEUE_DEPTH-1:0][SlotW-1:0] slots
);

  localparam int JoinedW = QUEUE_DEPTH * WordW;
  localparam int TotalW = PartialCountW + 2;
  localparam int WaitingW = QueueCountW + 1;

  typedef struct packed {
    logic [PartialW-1:0]               partial;
    logic [PartialCountW-1:0]          partial_bits;
    logic [QUEUE_DEPTH-1:0][SlotW-1:0] waiting_slots;
    logic [QueueCountW-1:0]            waiting;
  } context_t;

  context_t current;
  context_t updated;

  assign current      = slice_start ? '0 : context_t'(held_context);
  assign next_context = updated;

  assign oldest_valid = current.waiting != '0;
  assign oldest_slot  = current.waiting_slots[0];

  // ===========================================================================
  // Bit funnel
  // ===========================================================================

  logic [CHUNK_BITS-1:0] masked;
  logic [   JoinedW-1:0] joined;
  logic [    TotalW-1:0] total;
  logic [           1:0] complete;

  // bits above the length are not defined by the sender
  always_comb begin
    for (int b = 0; b < CHUNK_BITS; b++) begin
      masked[b] = chunk[b] && (LENGTH_WIDTH'(b) < length);
    end
  end

  assign joined = JoinedW'(current.partial) | (JoinedW'(masked) << current.partial_bits);
  assign total  = TotalW'(current.partial_bits) + TotalW'(length);

  always_comb begin
    if (total >= TotalW'(2 * WordW)) begin
      complete = 2'd2;
    end else if (total >= TotalW'(WordW)) begin
      complete = 2'd1;
    end else begin
      complete = 2'd0;
    end
  end

  // ===========================================================================
  // Waiting slots
  // ===========================================================================

  logic [QUEUE_DEPTH-1:0][SlotW-1:0] lined_up;
  logic [   WaitingW-1:0]            assigned;
  logic [   WaitingW-1:0]            kept;
  logic [QueueCountW-1:0]            leaving;

  // waiting slots first, then the slots granted in this step
  always_comb begin
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      if (QueueCountW'(k) < current.waiting) begin
        lined_up[k] = current.waiting_slots[k];
      end else begin
        lined_up[k] = first_slot + SlotW'(QueueCountW'(k) - current.waiting);
      end
    end
  end

  assign assigned = WaitingW'(current.waiting) + WaitingW'(grant);
  assign kept     = (assigned > WaitingW'(QUEUE_DEPTH)) ? WaitingW'(QUEUE_DEPTH) : assigned;

  // At slice end every waiting slot leaves, the partial word and zeros in it.
  always_comb begin
    if (slice_end) begin
      leaving = kept[QueueCountW-1:0];
    end else if (WaitingW'(complete) > kept) begin
      leaving = kept[QueueCountW-1:0];
    end else begin
      leaving = complete;
    end
  end

  assign word_count = leaving;

  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_words
    assign words[k] = joined[k*WordW+:WordW];
    assign slots[k] = lined_up[k];
  end

  // ===========================================================================
  // Update
  // ===========================================================================

  // Widened so that every case selects inside the vector. The top bit of each
  // word never belongs to a partial word.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3*WordW-1:0] joined_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  assign joined_wide = (3 * WordW)'(joined);

  always_comb begin
    case (complete)
      2'd0: updated.partial = joined_wide[0+:PartialW];
      2'd1: updated.partial = joined_wide[WordW+:PartialW];
      default: updated.partial = joined_wide[2*WordW+:PartialW];
    endcase
    updated.partial_bits = PartialCountW'(total - TotalW'(WordW) * TotalW'(complete));
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      updated.waiting_slots[k] = lined_up[k];
      for (int shift = 1; shift < QUEUE_DEPTH - k; shift++) begin
        if (int'(leaving) == shift) begin
          updated.waiting_slots[k] = lined_up[k+shift];
        end
      end
    end
    updated.waiting = QueueCountW'(kept - WaitingW'(leaving));
  end

endmodule
