// =============================================================================
// RM_IHPSG13_1P_1024x64_c2_bm_bist.sv : simulation model of the 1024x64 SRAM
// =============================================================================

module RM_IHPSG13_1P_1024x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 9:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 9:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  sch_sram_1p_model #(
      .WIDTH     (64),
      .ADDR_WIDTH(10)
  ) u_core (
      .clk      (A_CLK),
      .men      (A_MEN),
      .wen      (A_WEN),
      .ren      (A_REN),
      .addr     (A_ADDR),
      .din      (A_DIN),
      .bm       (A_BM),
      .dly      (A_DLY),
      .bist_clk (A_BIST_CLK),
      .bist_en  (A_BIST_EN),
      .bist_men (A_BIST_MEN),
      .bist_wen (A_BIST_WEN),
      .bist_ren (A_BIST_REN),
      .bist_addr(A_BIST_ADDR),
      .bist_din (A_BIST_DIN),
      .bist_bm  (A_BIST_BM),
      .dout     (A_DOUT)
  );

endmodule
