// =============================================================================
// sch_ram_sp_chk.sv : RAM wrapper access checker
// =============================================================================

module sch_ram_sp_chk #(
    parameter int DEPTH      = 1024,
    parameter int ADDR_WIDTH = 10
) (
    input logic                  clk,
    input logic                  en,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] addr
);

  localparam int SettleCycles = 64;

  // The wrapper has no reset. Its enable may be unknown only until the owner
  // leaves reset, which is taken as the first edge where en is known, or
  // SettleCycles edges at the latest.
  logic        settled;
  int unsigned edges;

  initial begin
    settled = 1'b0;
    edges   = 0;
  end

  always @(posedge clk) begin
    if (!$isunknown(en) || edges >= SettleCycles) begin
      settled <= 1'b1;
    end
    if (edges < SettleCycles) begin
      edges <= edges + 1;
    end
  end

  a_enable_known :
  assert property (@(posedge clk) settled |-> !$isunknown(en))
  else $error("%m: en unknown");

  a_access_known :
  assert property (@(posedge clk) en === 1'b1 |-> !$isunknown({we, addr}))
  else $error("%m: we or addr unknown on an access");

  a_address_range :
  assert property (@(posedge clk) en === 1'b1 |-> 32'(addr) < DEPTH)
  else $error("%m: address %0d outside %0d words", addr, DEPTH);

endmodule

bind sch_ram_sp sch_ram_sp_chk #(
    .DEPTH     (DEPTH),
    .ADDR_WIDTH($clog2(DEPTH))
) u_sch_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
