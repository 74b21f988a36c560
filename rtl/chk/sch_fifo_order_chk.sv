// =============================================================================
// sch_fifo_order_chk.sv : FIFO order and progress checker
// =============================================================================

module sch_fifo_order_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [          WIDTH-1:0] in_data,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int CountWidth = $clog2(DEPTH + 1);

  logic                  tracking;
  logic [CountWidth-1:0] ahead;
  logic [     WIDTH-1:0] data;
  logic [CountWidth-1:0] level;

  // Every push that finds the tracker free is tracked.
  sch_fifo_track #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_track (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (in_valid && in_ready),
      .pop     (out_valid && out_ready),
      .in_data (in_data),
      .pick    (1'b1),
      .tracking(tracking),
      .ahead   (ahead),
      .data    (data),
      .level   (level)
  );

  // ===========================================================================
  // Order
  // ===========================================================================

  a_level_shadow :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) count == level)
  else $error("%m: count %0d, pushes less pops %0d", count, level);

  a_tracked_inside :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) tracking |-> ahead < level)
  else $error("%m: tracked entry lost, %0d ahead of %0d", ahead, level);

  // Compared with === because units may push words with unknown fields.
  a_tracked_head :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) tracking && ahead == '0 |-> out_valid && out_data === data)
  else $error("%m: head %h, tracked entry %h", out_data, data);

  // ===========================================================================
  // Progress
  // ===========================================================================

  a_ready_with_room :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) $past(
      rst_n
  ) |-> in_ready == (32'(count) < DEPTH))
  else $error("%m: in_ready %b at level %0d of %0d", in_ready, count, DEPTH);

endmodule
