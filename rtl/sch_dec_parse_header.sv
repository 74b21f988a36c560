// =============================================================================
// sch_dec_parse_header.sv : block header field decode
// =============================================================================

module sch_dec_parse_header
  import sch_pkg::*;
(
    input  logic      [HdrMaxBits-1:0] bits,
    output sch_mode_e                  mode,
    output logic                       two,
    output logic      [          15:0] map,
    output logic      [           4:0] offset,
    output logic      [   HdrLenW-1:0] length
);

  localparam int OffsetPos = 2;
  localparam int FlagPos = 3;
  localparam int MapPos = 4;

  always_comb begin
    two    = 1'b0;
    map    = '0;
    offset = '0;
    if (!bits[0]) begin
      mode   = bits[1] ? ModeDpcm : ModeXform;
      length = HdrLenW'(2);
    end else if (!bits[1]) begin
      mode   = ModeBp;
      offset = bits[OffsetPos+:5];
      length = HdrLenW'(7);
    end else if (!bits[2]) begin
      mode   = ModeMid;
      length = HdrLenW'(3);
    end else begin
      mode = ModeTwo;
      two  = bits[FlagPos];
      if (two) begin
        map    = bits[MapPos+:16];
        length = HdrLenW'(HdrMaxBits);
      end else begin
        length = HdrLenW'(4);
      end
    end
  end

endmodule
