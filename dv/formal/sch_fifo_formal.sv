// =============================================================================
// sch_fifo_formal.sv : FIFO order and level proof harness
// =============================================================================

module sch_fifo_formal #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             pick
);

  localparam int CountWidth = $clog2(DEPTH + 1);

  logic                  in_ready;
  logic                  out_valid;
  logic [     WIDTH-1:0] out_data;
  logic [CountWidth-1:0] count;
  logic                  push;
  logic                  pop;
  logic                  tracking;
  logic [CountWidth-1:0] ahead;
  logic [     WIDTH-1:0] data;
  logic [CountWidth-1:0] level;

  sch_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  sch_fifo_track #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_track (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (push),
      .pop     (pop),
      .in_data (in_data),
      .pick    (pick),
      .tracking(tracking),
      .ahead   (ahead),
      .data    (data),
      .level   (level)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic started = 1'b0;
  logic settled = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    settled <= started && rst_n;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // level follows pushes and pops
  a_level :
  assert property (@(posedge clk) !settled || !rst_n || count == level);

  // tracked entry still inside
  a_inside :
  assert property (@(posedge clk) !settled || !rst_n || !tracking || ahead < level);

  // tracked entry shown at the head, in order and once
  a_head :
  assert property (@(posedge clk) !settled || !rst_n || !tracking || ahead != '0 || out_valid
      && out_data == data);

  // no pop while empty, no push while full
  a_bounds :
  assert property (@(posedge clk) !settled || !rst_n || (!pop || count != '0) && (!push
      || 32'(count) < DEPTH));

  // Helper invariants for induction: the pointers agree with the levels, and
  // the tracked entry sits in the body at its place behind the head.
  localparam int BodyDepth = DEPTH - 1;

  int   body_place;
  int   next_write;
  logic fifo_consistent;
  logic tracked_in_place;

  always_comb begin
    body_place = int'(u_fifo.read_pointer) + int'(ahead) - 1;
    if (body_place >= BodyDepth) begin
      body_place = body_place - BodyDepth;
    end
    next_write = int'(u_fifo.read_pointer) + int'(u_fifo.body_count);
    if (next_write >= BodyDepth) begin
      next_write = next_write - BodyDepth;
    end
  end

  assign fifo_consistent = int'(u_fifo.body_count) == int'(count) - int'(out_valid)
      && int'(u_fifo.read_pointer) < BodyDepth && int'(u_fifo.write_pointer) == next_write;
  assign tracked_in_place = !tracking || ahead == '0 || u_fifo.body[body_place[$clog2(
      BodyDepth+1
  )-1:0]] == data;

  a_pointers :
  assert property (@(posedge clk) !settled || !rst_n || fifo_consistent);

  a_tracked_place :
  assert property (@(posedge clk) !settled || !rst_n || tracked_in_place);

  // progress: output whenever not empty, input whenever not full
  a_progress :
  assert property (@(posedge clk) !settled || !rst_n || out_valid == (count != '0) && in_ready
      == (32'(count) < DEPTH));

endmodule
