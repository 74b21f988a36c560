// =============================================================================
// sch_dec_parse_rate_chk.sv : k context and rate control checker
// =============================================================================

module sch_dec_parse_rate_chk
  import sch_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   depth10,
    input logic [QpW-1:0]         qp_top,
    input logic                   fire,
    input logic [    1:0]         step,
    input logic                   ahead_ready,
    input logic [    2:0][KW-1:0] step_k,
    input logic [QpW-1:0]         block_qp,
    input logic                   k_read,
    input logic                   k_write
);

  logic [KW-1:0] k_top;

  assign k_top = depth10 ? KW'(13) : KW'(11);

  a_ahead_in_time :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fire && step == 2'd3 |-> ahead_ready)
  else $error("%m: next block's k and QP not ready at step 3");

  a_port_shared :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(k_read && k_write))
  else $error("%m: k store read and written in one clock");

  a_k_range :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fire |-> step_k[0] <= k_top && step_k[1] <= k_top && step_k[2] <= k_top)
  else $error("%m: k %0d %0d %0d above N + 3", step_k[0], step_k[1], step_k[2]);

  a_qp_range :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) fire |-> block_qp <= qp_top)
  else $error("%m: block qp %0d above QP_MAX", block_qp);

endmodule
