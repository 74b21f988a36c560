// =============================================================================
// sch_sram_1p_model.sv : behavioural core of the SG13G2 single-port SRAMs
// =============================================================================

module sch_sram_1p_model #(
    parameter int WIDTH      = 64,
    parameter int ADDR_WIDTH = 9
) (
    input  logic                  clk,
    input  logic                  men,
    input  logic                  wen,
    input  logic                  ren,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] din,
    input  logic [     WIDTH-1:0] bm,
    input  logic                  dly,
    input  logic                  bist_clk,
    input  logic                  bist_en,
    input  logic                  bist_men,
    input  logic                  bist_wen,
    input  logic                  bist_ren,
    input  logic [ADDR_WIDTH-1:0] bist_addr,
    input  logic [     WIDTH-1:0] bist_din,
    input  logic [     WIDTH-1:0] bist_bm,
    output logic [     WIDTH-1:0] dout
);

  localparam int Words = 2 ** ADDR_WIDTH;

  logic [WIDTH-1:0] array[Words];

  // One edge of the selected port. Unknown controls or an unknown address on
  // an access spoil the data they could reach, as the silicon would.
  task automatic access (input logic access_men, input logic access_wen, input logic access_ren,
                         input logic [ADDR_WIDTH-1:0] access_addr,
                         input logic [WIDTH-1:0] access_din, input logic [WIDTH-1:0] access_bm);
    logic [WIDTH-1:0] merged;

    if (access_men === 1'b0) begin
      return;
    end

    if ($isunknown({access_men, access_wen, access_ren, access_addr})) begin
      if (access_wen !== 1'b0) begin
        if ($isunknown(access_addr)) begin
          for (int word = 0; word < Words; word++) begin
            array[word] = 'x;
          end
        end else begin
          array[access_addr] = 'x;
        end
      end
      if (access_ren !== 1'b0) begin
        dout <= 'x;
      end
      return;
    end

    if (access_wen) begin
      merged = (array[access_addr] & ~access_bm) | (access_din & access_bm);
      array[access_addr] = merged;
      if (access_ren) begin
        dout <= merged;
      end
    end else if (access_ren) begin
      dout <= array[access_addr];
    end
  endtask

  // Only the recommended delay setting is modelled.
  always @(posedge clk) begin
    if (dly !== 1'b1) begin
      $error("%m: A_DLY must be tied high");
    end
    if (bist_en !== 1'b1) begin
      access (men, wen, ren, addr, din, bm);
    end
  end

  always @(posedge bist_clk) begin
    if (bist_en === 1'b1) begin
      access (bist_men, bist_wen, bist_ren, bist_addr, bist_din, bist_bm);
    end
  end

endmodule
