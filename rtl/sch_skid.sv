// =============================================================================
// sch_skid.sv : one-entry skid register on a valid/ready link
// =============================================================================

module sch_skid #(
    parameter int WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  // The register takes an input whenever it is empty, so the source is never
  // held by the consumer. An input that the consumer takes at once passes
  // through without a clock of delay.
  logic             full;
  logic             take;
  logic [WIDTH-1:0] held;

  assign in_ready  = rst_n && !full;
  assign take      = in_valid && in_ready;
  assign out_valid = full || take;
  assign out_data  = full ? held : in_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full <= 1'b0;
    end else if (take && !out_ready) begin
      full <= 1'b1;
    end else if (out_ready) begin
      full <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take && !out_ready) begin
      held <= in_data;
    end
  end

endmodule
