// =============================================================================
// sch_dec_parse_group.sv : one component group decode
// =============================================================================

module sch_dec_parse_group
  import sch_pkg::*;
  import sch_dec_parse_pkg::*;
#(
    parameter int COMP = 0
) (
    input  logic        [GroupMaxBits-1:0]                bits,
    input  logic        [ GroupValues-1:0][GroupLenW-1:0] starts,
    input  sch_mode_e                                     mode,
    input  logic                                          two,
    input  logic        [             1:0]                step,
    input  logic                                          depth10,
    input  logic        [             1:0]                rate,
    input  logic        [          KW-1:0]                k,
    output level_full_t [ GroupValues-1:0]                values,
    output logic        [          KW-1:0]                k_used
);

  logic [CodeSpanW-1:0] span;
  logic [GroupLenW-1:0] width;
  logic [GroupLenW-1:0] mid_width;

  assign span      = CodeSpanW'(bits);
  assign width     = GroupLenW'(comp_width(COMP, depth10));
  assign mid_width = GroupLenW'(mid_bits(COMP, 32'(rate)));

  // ===========================================================================
  // Golomb-Rice values at their starts
  // ===========================================================================

  level_full_t [GroupValues-1:0] rice_values;

  always_comb begin
    logic        [CodeMaxW-1:0] window;
    logic        [         3:0] ones;
    logic                       stop;
    logic        [        31:0] field;
    int unsigned                escape_width;

    escape_width = depth10 ? 14 : 12;
    for (int v = 0; v < GroupValues; v++) begin
      window = CodeMaxW'(span >> starts[v]);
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
        rice_values[v] = LevelFullW'((32'(ones) << k) | field);
      end else begin
        field          = 32'(window >> QCap) & ((32'd1 << escape_width) - 1);
        rice_values[v] = LevelFullW'(field);
      end
    end
  end

  // ===========================================================================
  // Fixed-length groups
  // ===========================================================================

  always_comb begin
    values = '0;
    k_used = k;
    case (mode)
      ModeMid: begin
        for (int v = 0; v < GroupValues; v++) begin
          values[v] = LevelFullW'((bits >> (32'(mid_width) * v)) & ((GroupMaxBits'(1) << mid_width) - 1));
        end
      end
      ModeTwo: begin
        if (step == 2'd0) begin
          values[0] = LevelFullW'(bits & ((GroupMaxBits'(1) << width) - 1));
          if (two) begin
            values[1] = LevelFullW'((bits >> width) & ((GroupMaxBits'(1) << width) - 1));
          end
        end
      end
      default: begin
        values = rice_values;
      end
    endcase
  end

endmodule
