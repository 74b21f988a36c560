// =============================================================================
// sch_mux_zero.sv : zero-fill and row-end queue of the mux
// =============================================================================

module sch_mux_zero
  import sch_pkg::*;
  import sch_mux_pkg::*;
#(
    parameter int DEPTH = MaxSlicesPerRow + 2
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic          [       BeatOffW-1:0] slice_beats,
    input  logic                                push_valid,
    output logic                                push_ready,
    input  sch_mux_zero_t                       push_entry,
    output logic                                offer_valid,
    output sch_mux_cmd_t                        offer,
    input  logic                                take,
    output logic                                idle,
    output logic          [$clog2(DEPTH+1)-1:0] count
);

  localparam int EntryW = $bits(sch_mux_zero_t);

  typedef struct packed {
    sch_mux_zero_t       entry;
    logic [BeatOffW-1:0] beats;
  } chunk_t;

  logic                       head_valid;
  logic                       head_ready;
  logic          [EntryW-1:0] head_data;
  sch_mux_zero_t              head;
  chunk_t                     chunk;
  logic                       active;
  logic                       finished;

  sch_fifo #(
      .WIDTH(EntryW),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_entry),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head_data),
      .count    (count)
  );

  assign head = sch_mux_zero_t'(head_data);
  assign head_ready = !active;

  // ===========================================================================
  // Chunker
  // ===========================================================================

  assign finished = chunk.entry.kind != ZeroFill || chunk.beats <= BeatOffW'(BurstBeats);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (!active) begin
      active <= head_valid;
    end else if (take && finished) begin
      active <= 1'b0;
    end
  end

  // The slice size holds for the whole frame, so the beats of a fill are
  // counted from it here instead of being queued.
  always_ff @(posedge clk) begin
    if (!active) begin
      chunk.entry <= head;
      chunk.beats <= slice_beats - head.beat;
    end else if (take) begin
      chunk.entry.beat <= chunk.entry.beat + BeatOffW'(BurstBeats);
      chunk.beats      <= chunk.beats - BeatOffW'(BurstBeats);
    end
  end

  // ===========================================================================
  // Command
  // ===========================================================================

  assign offer_valid = active;
  assign idle = !active && !head_valid;

  always_comb begin
    case (chunk.entry.kind)
      ZeroRowEnd: offer.kind = WrRowEnd;
      ZeroFrameEnd: offer.kind = WrFrameEnd;
      default: offer.kind = WrZero;
    endcase
    offer.slice = chunk.entry.slice;
    offer.row   = chunk.entry.row;
    offer.beat  = chunk.entry.beat;
    if (chunk.entry.kind != ZeroFill) begin
      offer.len = '0;
    end else if (chunk.beats >= BeatOffW'(BurstBeats)) begin
      offer.len = BurstLenW'(BurstBeats - 1);
    end else begin
      offer.len = BurstLenW'(chunk.beats - 1'b1);
    end
  end

endmodule
