// =============================================================================
// sch_ram_sp.sv : single-port RAM on flops or SG13G2 macros
// =============================================================================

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

  localparam int AddrWidth = $clog2(DEPTH);
  localparam int FlopBitsMax = 4096;

  if (DEPTH < 2) begin : g_bad_depth
    $error("sch_ram_sp: DEPTH must be at least 2");
  end

  if (WIDTH * DEPTH <= FlopBitsMax) begin : g_flops

    // ===========================================================================
    // Flop array
    // ===========================================================================

    logic [WIDTH-1:0] store[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        store[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= store[addr];
      end
    end

  end else begin : g_macros

    // ===========================================================================
    // Macro tiling
    // ===========================================================================

    localparam int ShallowRows = (DEPTH + 511) / 512;

    // One 1024x64 macro is smaller than two 512x64 ones, but a half-empty one
    // is not, so the deep macro is taken only for an even count of 512 rows.
    localparam bit SmallMacro = DEPTH <= 256 && WIDTH <= 48;
    localparam bit DeepMacro = !SmallMacro && ShallowRows % 2 == 0;
    localparam int MacroWidth = SmallMacro ? 48 : 64;
    localparam int MacroDepth = SmallMacro ? 256 : DeepMacro ? 1024 : 512;
    localparam int MacroAddrWidth = $clog2(MacroDepth);
    localparam int Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int RowWidth = Rows > 1 ? $clog2(Rows) : 1;
    localparam int TileWidth = Columns * MacroWidth;

    logic [MacroAddrWidth-1:0] macro_addr;
    logic [     TileWidth-1:0] macro_wdata;
    logic [     TileWidth-1:0] row_rdata   [2**RowWidth];
    logic [      RowWidth-1:0] row;
    logic [          Rows-1:0] row_enable;

    assign macro_wdata = TileWidth'(wdata);

    always_comb begin
      row_enable = '0;
      row_enable[row] = en;
    end

    // address split and read row
    if (Rows > 1) begin : g_row_select
      logic [RowWidth-1:0] read_row;

      assign macro_addr = addr[MacroAddrWidth-1:0];
      assign row        = addr[AddrWidth-1:MacroAddrWidth];

      // read row follows the last read, so rdata holds across writes
      always_ff @(posedge clk) begin
        if (en && !we) begin
          read_row <= row;
        end
      end

      assign rdata = row_rdata[read_row][WIDTH-1:0];
    end else begin : g_single_row
      assign macro_addr = MacroAddrWidth'(addr);
      assign row        = '0;
      assign rdata      = row_rdata[0][WIDTH-1:0];
    end

    // rows past the last macro row read as zero
    for (genvar r = Rows; r < 2 ** RowWidth; r++) begin : g_no_row
      assign row_rdata[r] = '0;
    end

    // macros
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        if (SmallMacro) begin : g_256x48
          RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (row_enable[r]),
              .A_WEN      (we),
              .A_REN      (!we),
              .A_ADDR     (macro_addr),
              .A_DIN      (macro_wdata[c*MacroWidth+:MacroWidth]),
              .A_DLY      (1'b1),
              .A_DOUT     (row_rdata[r][c*MacroWidth+:MacroWidth]),
              .A_BM       ({MacroWidth{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({MacroAddrWidth{1'b0}}),
              .A_BIST_DIN ({MacroWidth{1'b0}}),
              .A_BIST_BM  ({MacroWidth{1'b0}})
          );
        end else if (DeepMacro) begin : g_1024x64
          RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (row_enable[r]),
              .A_WEN      (we),
              .A_REN      (!we),
              .A_ADDR     (macro_addr),
              .A_DIN      (macro_wdata[c*MacroWidth+:MacroWidth]),
              .A_DLY      (1'b1),
              .A_DOUT     (row_rdata[r][c*MacroWidth+:MacroWidth]),
              .A_BM       ({MacroWidth{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({MacroAddrWidth{1'b0}}),
              .A_BIST_DIN ({MacroWidth{1'b0}}),
              .A_BIST_BM  ({MacroWidth{1'b0}})
          );
        end else begin : g_512x64
          RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (row_enable[r]),
              .A_WEN      (we),
              .A_REN      (!we),
              .A_ADDR     (macro_addr),
              .A_DIN      (macro_wdata[c*MacroWidth+:MacroWidth]),
              .A_DLY      (1'b1),
              .A_DOUT     (row_rdata[r][c*MacroWidth+:MacroWidth]),
              .A_BM       ({MacroWidth{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({MacroAddrWidth{1'b0}}),
              .A_BIST_DIN ({MacroWidth{1'b0}}),
              .A_BIST_BM  ({MacroWidth{1'b0}})
          );
        end
      end
    end

  end

endmodule
