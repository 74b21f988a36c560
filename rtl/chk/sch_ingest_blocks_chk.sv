// =============================================================================
// sch_ingest_blocks_chk.sv : block reader checker
// =============================================================================

module sch_ingest_blocks_chk
  import sch_ingest_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                active,
    input logic                second_line,
    input logic                issue_first,
    input logic                issue_second,
    input logic                block_valid,
    input logic                fifo_in_ready,
    input logic [RingPtrW-1:0] write_ptr,
    input logic [RingPtrW-1:0] line1_ptr,
    input logic [RingPtrW-1:0] free_ptr
);

  logic [RingPtrW-1:0] written_ahead;
  logic [RingPtrW-1:0] held;

  assign written_ahead = write_ptr - line1_ptr;
  assign held          = write_ptr - free_ptr;

  a_queue_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) block_valid |-> fifo_in_ready)
  else $error("%m: block pushed into a full queue");

  a_line1_written :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) issue_second |-> written_ahead != '0 && 32'(written_ahead) <= RingDepth)
  else $error("%m: line 1 word read before it was written");

  a_held_range :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) 32'(held) <= RingDepth)
  else $error("%m: free pointer ahead of the write pointer");

  a_pair_of_reads :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) issue_first |-> ##2 issue_second)
  else $error("%m: line 1 read did not follow on the next read slot");

  a_idle_reader :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !active |-> !second_line && !issue_first)
  else $error("%m: read issued while idle");

endmodule
