// =============================================================================
// sch_mux_zero_order_chk.sv : zero queue order and chunking checker
// =============================================================================

module sch_mux_zero_order_chk
  import sch_pkg::*;
  import sch_mux_pkg::*;
#(
    parameter int DEPTH = MaxSlicesPerRow + 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic          [BeatOffW-1:0] slice_beats,
    input logic                         push_valid,
    input logic                         push_ready,
    input sch_mux_zero_t                push_entry,
    input logic                         leaves_queue,
    input logic                         offer_valid,
    input sch_mux_cmd_t                 offer,
    input logic                         take,
    input logic                         idle
);

  localparam int CountWidth = $clog2(DEPTH + 1);
  localparam int EntryW = $bits(sch_mux_zero_t);

  // ===========================================================================
  // Tracked entry
  // ===========================================================================

  logic                           tracking;
  logic          [CountWidth-1:0] ahead;
  sch_mux_zero_t                  entry;
  logic          [CountWidth-1:0] level;

  // Every push that finds the tracker free is tracked.
  sch_fifo_track #(
      .WIDTH(EntryW),
      .DEPTH(DEPTH)
  ) u_track (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (push_valid && push_ready),
      .pop     (leaves_queue),
      .in_data (push_entry),
      .pick    (1'b1),
      .tracking(tracking),
      .ahead   (ahead),
      .data    (entry),
      .level   (level)
  );

  logic                          chunking;
  logic                          just_ended;
  sch_mux_zero_t                 expected;
  logic          [ BeatOffW-1:0] expected_left;
  logic                          expected_last;
  logic          [ BeatOffW-1:0] expected_beats;
  logic          [BurstLenW-1:0] expected_len;
  sch_wr_cmd_e                   expected_kind;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunking   <= 1'b0;
      just_ended <= 1'b0;
    end else begin
      just_ended <= chunking && take && expected_last;
      if (tracking && ahead == '0 && leaves_queue) begin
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
  end

  assign expected_last = expected.kind != ZeroFill || expected_left <= BeatOffW'(BurstBeats);
  assign expected_beats = expected.kind != ZeroFill ? BeatOffW'(1)
      : expected_left >= BeatOffW'(BurstBeats) ? BeatOffW'(BurstBeats) : expected_left;
  assign expected_len = BurstLenW'(expected_beats - 1'b1);
  assign expected_kind = expected.kind == ZeroRowEnd ? WrRowEnd
      : expected.kind == ZeroFrameEnd ? WrFrameEnd : WrZero;

  // ===========================================================================
  // Entries
  // ===========================================================================

  a_entry_legal :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) push_valid |-> push_entry.kind != 2'd3 &&
      (push_entry.kind != ZeroFill || push_entry.beat < slice_beats))
  else $error("%m: zero queue entry of kind %0d at beat %0d", push_entry.kind, push_entry.beat);

  // ===========================================================================
  // Commands of the tracked entry
  // ===========================================================================

  a_tracked_inside :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) tracking |-> ahead < level)
  else $error("%m: tracked zero queue entry lost, %0d ahead of %0d", ahead, level);

  a_offered :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) chunking |-> offer_valid)
  else $error("%m: tracked zero queue entry not offered");

  a_command :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) chunking |-> offer.kind == expected_kind && offer.slice == expected.slice &&
      offer.row == expected.row && offer.beat == expected.beat && offer.len == expected_len)
  else
    $error(
        "%m: command at beat %0d len %0d, expected beat %0d len %0d",
        offer.beat,
        offer.len,
        expected.beat,
        expected_len
    );

  a_fill_end :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) chunking && expected.kind == ZeroFill &&
      expected_last |-> 32'(offer.beat) + 32'(offer.len) + 1 == 32'(slice_beats))
  else
    $error("%m: zero fill ends at beat %0d of %0d", offer.beat + BeatOffW'(offer.len), slice_beats);

  // The fill lengths are worked out from the slice size, and the queue proof
  // assumes it, so it must hold while anything is queued. The clock after a
  // reset is left out, because the reset empties the queue and may change the
  // size while $past still sees the queue busy.
  a_slice_held :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) $past(
      rst_n && !idle
  ) |-> $stable(
      slice_beats
  ))
  else $error("%m: slice size changed while the zero queue was busy");

  a_no_repeat :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) just_ended |-> !offer_valid)
  else $error("%m: zero queue entry offered after its last command");

endmodule
