// =============================================================================
// sch_ingest_frame_chk.sv : framing state checker
// =============================================================================

module sch_ingest_frame_chk
  import sch_pkg::*;
  import sch_ingest_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 tvalid,
    input logic                 tready,
    input logic [   TuserW-1:0] tuser,
    input logic                 enc_en,
    input logic                 idle_like,
    input logic                 generating,
    input logic                 padding_or_filling,
    input logic                 held_valid,
    input logic                 held_pop,
    input logic                 beat_valid,
    input logic                 stall,
    input logic [LineBeatW-1:0] beat_count,
    input logic [LineBeatW-1:0] line_beats_last,
    input logic [          5:0] events
);

  a_disabled_closed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) idle_like && !enc_en |-> !tready)
  else $error("%m: input open while disabled and idle");

  a_generating_closed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) generating |-> !tready)
  else $error("%m: input open while padding or filling");

  a_generating_rate :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) padding_or_filling && !stall |-> beat_valid)
  else $error("%m: padding or fill missed a clock");

  a_sof_outside_frame :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) tvalid && tready && tuser[TuserSof] |-> idle_like)
  else $error("%m: SOF taken inside a frame");

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) tvalid && tready |-> !held_valid || held_pop)
  else $error("%m: beat register overwritten");

  a_no_beat_in_stall :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) stall |-> !beat_valid)
  else $error("%m: beat sent into a stalled line buffer");

  a_position :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) beat_valid && !idle_like |-> beat_count <= line_beats_last)
  else $error("%m: beat %0d past the line end %0d", beat_count, line_beats_last);

  a_one_event :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $onehot0(events))
  else $error("%m: two events in one clock: %b", events);

endmodule
