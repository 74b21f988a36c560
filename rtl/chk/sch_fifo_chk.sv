// =============================================================================
// sch_fifo_chk.sv : FIFO level and output checker
// =============================================================================

module sch_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) push |-> 32'(count) < DEPTH)
  else $error("%m: push while full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) pop |-> count != 0)
  else $error("%m: pop while empty");

  a_count_range :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) 32'(count) <= DEPTH)
  else $error("%m: count %0d above %0d", count, DEPTH);

  a_count_step :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rst_n && $past(
      rst_n
  ) |-> count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("%m: count does not follow pushes and pops");

  a_valid_level :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) out_valid == (count != 0))
  else $error("%m: out_valid disagrees with count");

  a_ready_level :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) in_ready |-> 32'(count) < DEPTH)
  else $error("%m: in_ready while full");

  // output side
  sch_hs_chk #(
      .WIDTH(WIDTH)
  ) u_out_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

endmodule

bind sch_fifo sch_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_sch_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
