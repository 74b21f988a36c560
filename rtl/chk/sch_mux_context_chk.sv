// =============================================================================
// sch_mux_context_chk.sv : context bank and SRAM job checker
// =============================================================================

module sch_mux_context_chk
  import sch_pkg::*;
#(
    parameter int BANKS = 3
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            fire,
    input logic                            found,
    input logic [BANKS-1:0]                hit,
    input logic [BANKS-1:0]                ready,
    input logic [BANKS-1:0][SliceColW-1:0] home,
    input logic                            start,
    input logic                            capture,
    input logic                            ram_en,
    input logic                            ram_we,
    input logic [BANKS-1:0]                job_owner
);

  a_fire_found :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) fire |-> found)
  else $error("%m: a step fired without its context");

  a_one_hit :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $onehot0(hit))
  else $error("%m: more than one bank answers the step");

  for (genvar a = 0; a < BANKS; a++) begin : g_home
    for (genvar b = a + 1; b < BANKS; b++) begin : g_other
      a_home_unique :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) !(ready[a] && ready[b] && home[a] == home[b]))
      else $error("%m: banks %0d and %0d both hold column %0d", a, b, home[a]);
    end
  end

  // Reads land one clock late, so the write-back of a new job must not
  // follow a read before its last word is taken.
  a_start_after_capture :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) start |-> !capture && !ram_en)
  else $error("%m: a job started while the previous one was still running");

  a_capture_after_read :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) capture |-> $past(
      rst_n && ram_en && !ram_we
  ))
  else $error("%m: a capture without a read before it");

  a_job_bank_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) (job_owner & hit) == '0)
  else $error("%m: a step used the bank of a running job");

endmodule
