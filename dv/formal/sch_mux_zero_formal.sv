// =============================================================================
// sch_mux_zero_formal.sv : zero queue chunking proof harness
// =============================================================================

module sch_mux_zero_formal
  import sch_pkg::*;
  import sch_mux_pkg::*;
#(
    parameter int DEPTH = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic          [BeatOffW-1:0] slice_beats,
    input logic                         push_valid,
    input sch_mux_zero_t                push_entry,
    input logic                         take_request,
    input logic                         pick
);

  localparam int CountWidth = $clog2(DEPTH + 1);
  localparam int EntryW = $bits(sch_mux_zero_t);

  logic                          push_ready;
  logic                          offer_valid;
  sch_mux_cmd_t                  offer;
  logic                          take;
  logic                          idle;
  logic         [CountWidth-1:0] count;

  assign take = offer_valid && take_request;

  sch_mux_zero #(
      .DEPTH(DEPTH)
  ) u_zero (
      .clk        (clk),
      .rst_n      (rst_n),
      .slice_beats(slice_beats),
      .push_valid (push_valid),
      .push_ready (push_ready),
      .push_entry (push_entry),
      .offer_valid(offer_valid),
      .offer      (offer),
      .take       (take),
      .idle       (idle),
      .count      (count)
  );

  // ===========================================================================
  // Reset and entry rules
  // ===========================================================================

  logic                started = 1'b0;
  logic                live;
  logic [BeatOffW-1:0] frame_beats;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!started) begin
      frame_beats <= slice_beats;
    end
  end

  assign live = started && rst_n;

  // The slice size holds for the whole run, a fill starts inside the slice
  // region, and no entry has the unused kind.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (slice_beats == frame_beats);
    end
    assume (push_entry.kind != 2'd3);
    assume (push_entry.kind != ZeroFill || push_entry.beat < slice_beats);
  end

  // ===========================================================================
  // Tracked entry
  // ===========================================================================

  logic                           tracking;
  logic          [CountWidth-1:0] ahead;
  sch_mux_zero_t                  entry;
  logic          [CountWidth-1:0] level;
  logic                           leaves_queue;

  assign leaves_queue = u_zero.head_valid && u_zero.head_ready;

  sch_fifo_track #(
      .WIDTH(EntryW),
      .DEPTH(DEPTH)
  ) u_track (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (push_valid && push_ready),
      .pop     (leaves_queue),
      .in_data (push_entry),
      .pick    (pick),
      .tracking(tracking),
      .ahead   (ahead),
      .data    (entry),
      .level   (level)
  );

  // Once out of the queue, the tracked entry is cut into commands. The
  // shadow keeps the next beat and the beats still to be written.
  logic                          chunking;
  sch_mux_zero_t                 expected;
  logic          [ BeatOffW-1:0] expected_left;
  logic                          expected_last;
  logic          [ BeatOffW-1:0] expected_beats;
  logic          [BurstLenW-1:0] expected_len;
  sch_wr_cmd_e                   expected_kind;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunking <= 1'b0;
    end else if (tracking && ahead == '0 && leaves_queue) begin
      chunking      <= 1'b1;
      expected      <= entry;
      expected_left <= slice_beats - entry.beat;
    end else if (chunking && take) begin
      if (expected_last) begin
        chunking <= 1'b0;
      end
      expected.beat <= expected.beat + BeatOffW'(BurstBeats);
      expected_left <= expected_left - BeatOffW'(BurstBeats);
    end
  end

  assign expected_last = expected.kind != ZeroFill || expected_left <= BeatOffW'(BurstBeats);
  assign expected_beats = expected.kind != ZeroFill ? BeatOffW'(1)
      : expected_left >= BeatOffW'(BurstBeats) ? BeatOffW'(BurstBeats) : expected_left;
  assign expected_len = BurstLenW'(expected_beats - 1'b1);
  assign expected_kind = expected.kind == ZeroRowEnd ? WrRowEnd
      : expected.kind == ZeroFrameEnd ? WrFrameEnd : WrZero;

  // ===========================================================================
  // Properties
  // ===========================================================================

  // the queue's level follows pushes and pops
  a_level :
  assert property (@(posedge clk) !live || count == level);

  // the tracked entry is offered as soon as it leaves the queue
  a_offered :
  assert property (@(posedge clk) !live || !chunking || offer_valid);

  // every command of the entry, in order, covers the next beats
  a_command :
  assert property (@(posedge clk) !live || !chunking || offer.kind == expected_kind
      && offer.slice == expected.slice && offer.row == expected.row
      && offer.beat == expected.beat && offer.len == expected_len);

  // nothing of the entry is offered after its last command
  logic just_ended;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      just_ended <= 1'b0;
    end else begin
      just_ended <= chunking && take && expected_last;
    end
  end

  a_no_repeat :
  assert property (@(posedge clk) !live || !just_ended || !offer_valid);

  // helper: the chunk register holds the tracked entry while it is cut
  a_chunk :
  assert property (@(posedge clk) !live || !chunking || u_zero.active &&
      u_zero.chunk.entry == expected && u_zero.chunk.beats == expected_left);

endmodule
