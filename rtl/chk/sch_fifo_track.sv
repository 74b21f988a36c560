// =============================================================================
// sch_fifo_track.sv : shadow tracker of one FIFO entry
// =============================================================================

module sch_fifo_track #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push,
    input  logic                       pop,
    input  logic [          WIDTH-1:0] in_data,
    input  logic                       pick,
    output logic                       tracking,
    output logic [$clog2(DEPTH+1)-1:0] ahead,
    output logic [          WIDTH-1:0] data,
    output logic [$clog2(DEPTH+1)-1:0] level
);

  localparam int CountWidth = $clog2(DEPTH + 1);

  logic leaving;
  logic start;

  // The tracked entry leaves on the pop that finds nothing ahead of it. A
  // push with pick set starts tracking whenever the tracker is free, also in
  // the clock its last entry leaves.
  assign leaving = tracking && pop && ahead == '0;
  assign start   = push && pick && (!tracking || leaving);

  // ===========================================================================
  // Shadow level and tracked entry
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level    <= '0;
      tracking <= 1'b0;
      ahead    <= '0;
    end else begin
      level <= level + CountWidth'(push) - CountWidth'(pop);
      if (start) begin
        tracking <= 1'b1;
        ahead    <= level - CountWidth'(pop);
      end else if (leaving) begin
        tracking <= 1'b0;
      end else if (tracking && pop) begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      data <= in_data;
    end
  end

endmodule
