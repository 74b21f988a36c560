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
  logic [BeatOffW-1:0] last_slice_beats;

  always_ff @(posedge clk) begin
    started          <= 1'b1;
    last_slice_beats <= slice_beats;
  end

  assign live = started && rst_n;

  // The slice size changes only while the queue is idle, a fill starts
  // inside the slice region, and no entry has the unused kind.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (live && !idle) begin
      assume (slice_beats == last_slice_beats);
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

  // the last command of a fill ends at the slice region end
  a_fill_end :
  assert property (@(posedge clk) !live || !chunking || expected.kind != ZeroFill ||
      !expected_last || 32'(offer.beat) + 32'(offer.len) + 1 == 32'(slice_beats));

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

  // ===========================================================================
  // Helper invariants
  // ===========================================================================

  // helper: the chunk register holds the tracked entry while it is cut
  a_chunk :
  assert property (@(posedge clk) !live || !chunking || u_zero.active &&
      u_zero.chunk.entry == expected && u_zero.chunk.beats == expected_left);

  // helper: a queued fill starts inside the slice region
  a_queued_fill :
  assert property (@(posedge clk) !live || !tracking || entry.kind != ZeroFill ||
      entry.beat < slice_beats);

  // helper: a fill being cut still has beats, and its next beat and the
  // beats left add up to the slice size without a carry out
  a_fill_left :
  assert property (@(posedge clk) !live || !chunking || expected.kind != ZeroFill ||
      expected_left != '0 && {1'b0, expected.beat} + {1'b0, expected_left} == {1'b0, slice_beats});

  // helper: the write pointer runs the stored entries ahead of the read
  // pointer, and the queue takes a push only with room for it
  a_pointers :
  assert property (@(posedge clk) !live || u_zero.stored <= CountWidth'(DEPTH) &&
      count <= CountWidth'(DEPTH) && (!push_ready || count < CountWidth'(DEPTH)) &&
      int'(u_zero.write_addr) == (int'(u_zero.read_addr) + int'(u_zero.stored)) % DEPTH);

  // helper: the tracked entry sits in the head register or in the RAM word
  // that its place in the queue gives
  int tracked_word;

  assign tracked_word = (int'(u_zero.read_addr) + int'(ahead) - int'(u_zero.head_valid)) % DEPTH;

  a_tracked_inside :
  assert property (@(posedge clk) !live || !tracking || ahead < level);

  a_tracked_head :
  assert property (@(posedge clk) !live || !tracking || ahead != '0 || !u_zero.head_valid ||
      u_zero.head == entry);

  a_tracked_word :
  assert property (@(posedge clk) !live || !tracking || int'(ahead) < int'(u_zero.head_valid) ||
      u_zero.u_ram.g_flops.store[tracked_word] == entry);

endmodule
