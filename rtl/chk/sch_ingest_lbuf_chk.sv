// =============================================================================
// sch_ingest_lbuf_chk.sv : line buffer ring checker
// =============================================================================

module sch_ingest_lbuf_chk
  import sch_ingest_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                write_fire,
    input logic                read_enable,
    input logic                read_slot,
    input logic                stall,
    input logic                word_done,
    input logic                pending_valid,
    input logic [RingPtrW-1:0] occupancy
);

  a_occupancy :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) 32'(occupancy) <= RingDepth)
  else $error("%m: ring holds %0d words", occupancy);

  a_read_in_read_slot :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) read_enable |-> read_slot)
  else $error("%m: read outside a read slot");

  a_single_access :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(write_fire && read_enable))
  else $error("%m: read and write in one clock");

  a_stall_cause :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) stall |-> word_done && pending_valid)
  else $error("%m: stall without a waiting word");

  a_known :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !$isunknown(
      {write_fire, read_enable, stall}
  ))
  else $error("%m: ring control unknown");

endmodule
