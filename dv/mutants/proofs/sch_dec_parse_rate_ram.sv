// =============================================================================
// sch_dec_parse_rate_ram.sv : k store with shared free read data, for proofs
// =============================================================================

// Stands in for sch_ram_sp in the two-copy proof of the parser's rate
// control. A read returns the free word of the proof harness, which is one
// word for both copies, so reads of one address in one clock agree.
module sch_ram_sp #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 1024
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  always_ff @(posedge clk) begin
    if (en && !we) begin
      rdata <= WIDTH'(sch_dec_parse_rate_miter.ram_word);
    end
  end

endmodule
