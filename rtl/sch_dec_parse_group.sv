// =============================================================================
// sch_dec_parse_group.sv : one component group decode
// =============================================================================

module sch_dec_parse_group
  import sch_pkg::*;
#(
    parameter int COMP = 0
) (
    input  logic      [GroupMaxBits-1:0] bits,
    input  sch_mode_e                    mode,
    input  logic                         two,
    input  logic      [             1:0] step,
    input  logic                         depth10,
    input  logic      [             1:0] rate,
    input  logic      [          KW-1:0] k,
    output sch_val_t  [             3:0] values,
    output logic      [   GroupLenW-1:0] length,
    output logic      [          KW-1:0] k_used
);

  localparam int GroupValues = 4;
  localparam int PosW = GroupLenW;

  logic [GroupLenW-1:0] width;
  logic [GroupLenW-1:0] mid_width;

  assign width     = GroupLenW'(comp_width(COMP, depth10));
  assign mid_width = GroupLenW'(mid_bits(COMP, 32'(rate)));

  // ===========================================================================
  // Golomb-Rice group
  // ===========================================================================

  sch_val_t [GroupValues-1:0] rice_values;
  logic     [  GroupLenW-1:0] rice_length;

  always_comb begin
    logic        [        PosW-1:0] pos;
    logic        [GroupMaxBits-1:0] window;
    logic        [             3:0] ones;
    logic                           stop;
    logic        [   GroupLenW-1:0] code_length;
    logic        [            31:0] field;
    int unsigned                    escape_width;

    escape_width = depth10 ? 14 : 12;
    pos          = '0;
    for (int v = 0; v < GroupValues; v++) begin
      window = bits >> pos;
      ones   = '0;
      stop   = 1'b0;
      for (int b = 0; b < QCap; b++) begin
        if (!stop && window[b]) begin
          ones = ones + 1'b1;
        end else begin
          stop = 1'b1;
        end
      end
      if (32'(ones) < QCap) begin
        field          = 32'(window >> (32'(ones) + 1)) & ((32'd1 << k) - 1);
        rice_values[v] = ValW'((32'(ones) << k) | field);
        code_length    = GroupLenW'(32'(ones) + 1 + 32'(k));
      end else begin
        field          = 32'(window >> QCap) & ((32'd1 << escape_width) - 1);
        rice_values[v] = ValW'(field);
        code_length    = GroupLenW'(QCap + escape_width);
      end
      pos = pos + code_length;
    end
    rice_length = pos;
  end

  // ===========================================================================
  // Fixed-length groups
  // ===========================================================================

  always_comb begin
    values = '0;
    length = '0;
    k_used = '0;
    case (mode)
      ModeMid: begin
        for (int v = 0; v < GroupValues; v++) begin
          values[v] = ValW'((bits >> (32'(mid_width) * v)) & ((GroupMaxBits'(1) << mid_width) - 1));
        end
        length = mid_width << 2;
      end
      ModeTwo: begin
        if (step == 2'd0) begin
          values[0] = ValW'(bits & ((GroupMaxBits'(1) << width) - 1));
          if (two) begin
            values[1] = ValW'((bits >> width) & ((GroupMaxBits'(1) << width) - 1));
            length    = width << 1;
          end else begin
            length = width;
          end
        end
      end
      default: begin
        values = rice_values;
        length = rice_length;
        k_used = k;
      end
    endcase
  end

endmodule
