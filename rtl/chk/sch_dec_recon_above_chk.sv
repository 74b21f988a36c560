// =============================================================================
// sch_dec_recon_above_chk.sv : line store queue and window checker
// =============================================================================

module sch_dec_recon_above_chk #(
    parameter int QueueCols = 3,
    parameter int CountW    = 3,
    parameter int AddrW     = 9,
    parameter int Words     = 480
) (
    input logic              clk,
    input logic              rst_n,
    input logic              frame_start,
    input logic              rd_active,
    input logic              rd_line,
    input logic              rd_issue,
    input logic              rd_written,
    input logic [CountW-1:0] q_alloc,
    input logic [CountW-1:0] q_count,
    input logic              pop,
    input logic              out_load,
    input logic              wr_busy,
    input logic              ram_en,
    input logic [ AddrW-1:0] ram_addr,
    input logic              leave,
    input logic              aligned
);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rd_issue && !rd_line |-> int'(q_alloc) < QueueCols)
  else $error("%m: column read into a full queue");

  a_queue_filled :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) q_count <= q_alloc)
  else $error("%m: queue count %0d of %0d allocated", q_count, q_alloc);

  a_pop_filled :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) pop |-> q_count != '0)
  else $error("%m: window shifted from an empty queue");

  a_reader_idle_at_frame :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) frame_start |-> !rd_active && !rd_line && q_alloc == '0)
  else $error("%m: frame started with reads of the last frame left");

  a_read_written :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rd_issue && !rd_line |-> rd_written)
  else $error("%m: column read before its block was written");

  a_write_spacing :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) out_load |-> !wr_busy)
  else $error("%m: block finished while the last one was still being written");

  a_address :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) ram_en |-> int'(ram_addr) < Words)
  else $error("%m: address %0d past the line store", ram_addr);

  a_leave_aligned :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) leave |-> aligned)
  else $error("%m: block left before the window was aligned");

endmodule
