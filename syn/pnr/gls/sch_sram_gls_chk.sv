// =============================================================================
// sch_sram_gls_chk.sv : known controls at the SRAM macros of a netlist
// =============================================================================

module sch_sram_gls_chk
  import sch_tb_dpi_pkg::*;
#(
    parameter int AddressW = 9
) (
    input logic                A_CLK,
    input logic                A_MEN,
    input logic                A_WEN,
    input logic                A_REN,
    input logic [AddressW-1:0] A_ADDR,
    input logic                A_BIST_EN
);

  // The kit's model takes an unknown enable as low, so it would neither
  // write nor read, and the unknown would go unseen at the outputs.
  a_enables_known :
  assert property (@(posedge A_CLK) tb.rst_n |-> !$isunknown({A_MEN, A_WEN, A_REN, A_BIST_EN}))
  else tb_fail($sformatf("%m: a macro enable is unknown out of reset"));

  a_address_known :
  assert property (@(posedge A_CLK) tb.rst_n && A_MEN |-> !$isunknown(A_ADDR))
  else tb_fail($sformatf("%m: the macro address is unknown while enabled"));

endmodule

bind RM_IHPSG13_1P_1024x64_c2_bm_bist sch_sram_gls_chk #(
    .AddressW(10)
) u_gls_chk (
    .A_CLK    (A_CLK),
    .A_MEN    (A_MEN),
    .A_WEN    (A_WEN),
    .A_REN    (A_REN),
    .A_ADDR   (A_ADDR),
    .A_BIST_EN(A_BIST_EN)
);

bind RM_IHPSG13_1P_512x64_c2_bm_bist sch_sram_gls_chk #(
    .AddressW(9)
) u_gls_chk (
    .A_CLK    (A_CLK),
    .A_MEN    (A_MEN),
    .A_WEN    (A_WEN),
    .A_REN    (A_REN),
    .A_ADDR   (A_ADDR),
    .A_BIST_EN(A_BIST_EN)
);

bind RM_IHPSG13_1P_256x48_c2_bm_bist sch_sram_gls_chk #(
    .AddressW(8)
) u_gls_chk (
    .A_CLK    (A_CLK),
    .A_MEN    (A_MEN),
    .A_WEN    (A_WEN),
    .A_REN    (A_REN),
    .A_ADDR   (A_ADDR),
    .A_BIST_EN(A_BIST_EN)
);
