// =============================================================================
// sch_dec_parse_window_chk.sv : read window and lookahead invariants
// =============================================================================

module sch_dec_parse_window_chk
  import sch_pkg::*;
  import sch_dec_parse_pkg::*;
#(
    parameter int COLS = 2 ** SliceColW
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic [WindowShiftW-1:0]                      window_shift,
    input logic [        COLS-1:0][       LinePtrW-1:0] alloc,
    input logic [        COLS-1:0][       LinePtrW-1:0] landed,
    input logic [        COLS-1:0][       LinePtrW-1:0] freed,
    input logic                                         beat_take,
    input logic [            11:0]                      outstanding,
    input logic [             2:0][LookaheadCountW-1:0] lookahead_bytes,
    input logic [             2:0]                      lookahead_busy,
    input logic [  SlotCountW-1:0]                      consume,
    input logic                                         load_valid,
    input logic                                         release_valid,
    input logic                                         release_keep,
    input logic                                         take_upcoming,
    input logic                                         load_skipped,
    input logic [   SliceColW-1:0]                      load_col,
    input logic [    LinePtrW-1:0]                      load_line,
    input logic [   LineByteW-1:0]                      load_drop,
    input logic [   SliceColW-1:0]                      back_col,
    input logic [    LinePtrW-1:0]                      back_next_line,
    input logic [   LineByteW-1:0]                      back_drop,
    input logic                                         back_pending,
    input logic [             1:0]                      held_count,
    input logic                                         line_done,
    input logic                                         r_ready,
    input logic                                         bank_write,
    input logic                                         bank_read,
    input logic                                         write_bank,
    input logic                                         read_bank,
    input logic                                         front_pick,
    input logic                                         yield
);

  // lookahead buffers of the running segment, the next and the one after
  localparam int Front = 0;
  localparam int Back = 1;
  localparam int Third = 2;

  logic [LinePtrW-1:0] window_lines;

  assign window_lines = LinePtrW'(BufferLines) >> window_shift;

  for (genvar c = 0; c < COLS; c++) begin : g_col
    a_window_room :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) alloc[c] - freed[c] <= window_lines)
    else
      $error(
          "%m: column %0d holds %0d lines in a window of %0d", c, alloc[c] - freed[c], window_lines
      );

    a_landed_allocated :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) alloc[c] - landed[c] <= LinePtrW'(BufferLines))
    else $error("%m: column %0d landed past its allocation", c);
  end

  // landing-line hold
  localparam int HoldLines = 3;

  a_hold_room :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) 32'(held_count) + 32'(line_done) <= HoldLines)
  else $error("%m: a line landed on a full hold");

  a_hold_stops_beats :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) 32'(held_count) + 32'(line_done) == HoldLines |-> !r_ready)
  else $error("%m: beats taken while the landing-line hold is full");

  // read buffer banks
  a_bank_clash :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) bank_write && bank_read |-> write_bank != read_bank)
  else $error("%m: a landing line and a read in bank %0d in one clock", read_bank);

  a_yield_not_front :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) yield |-> !front_pick)
  else $error("%m: the running segment's read gave way to a landing line");

  a_yield_full_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) yield |-> 32'(held_count) >= HoldLines - 1)
  else $error("%m: a read gave way to a landing line with %0d lines held", held_count);

  a_no_stray_beat :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) beat_take |-> outstanding != '0)
  else $error("%m: read data beyond the requested beats");

  for (genvar b = 0; b < 3; b++) begin : g_buffer
    a_lookahead_capacity :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) 32'(lookahead_bytes[b]) <= LookaheadBytes)
    else $error("%m: lookahead buffer %0d holds %0d bytes", b, lookahead_bytes[b]);
  end

  // A switch to a found segment finds its lookahead in the back buffer and
  // leaves the third buffer empty. The old front is kept only while the third
  // buffer is empty.
  a_switch_back_loaded :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) take_upcoming |-> lookahead_busy[Back])
  else $error("%m: switch to a back buffer that was never loaded");

  a_switch_third_moves :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) release_valid |=> !lookahead_busy[Third])
  else $error("%m: third lookahead buffer still busy after a switch");

  a_keep_without_third :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) release_valid && release_keep |-> !lookahead_busy[Third])
  else $error("%m: old front kept while the third buffer was loaded");

  a_consume_present :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) 32'(consume) * SlotBytes <= 32'(lookahead_bytes[Front]))
  else $error("%m: %0d slots taken from %0d bytes", consume, lookahead_bytes[Front]);

  a_load_release_apart :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(load_valid && release_valid))
  else $error("%m: lookahead loaded and released in one clock");

  // kept back buffer
  localparam int BytePosW = LinePtrW + LineByteW;

  logic [BytePosW-1:0] back_start;
  logic [BytePosW-1:0] load_start;

  assign back_start = {back_next_line - LinePtrW'(back_pending), back_drop}
                    - BytePosW'(lookahead_bytes[1]);
  assign load_start = {load_line, load_drop};

  a_kept_back_matches :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) load_skipped |-> lookahead_busy[Back] && back_col == load_col && back_start == load_start)
  else
    $error(
        "%m: kept lookahead of column %0d starts at byte %0d, the context at byte %0d",
        back_col,
        back_start,
        load_start
    );

endmodule
