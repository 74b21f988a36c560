// =============================================================================
// sch_ent_enc.sv : block code to header and group chunks
// =============================================================================

module sch_ent_enc
  import sch_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1
) (
    input logic           clk,
    input logic           rst_n,
          sch_code_if.dst code,
          sch_cfg_if.dst  cfg,
          sch_step_if.src step
);

  localparam int Comps = 3;
  localparam int Fields = 4;
  localparam int Steps = 4;
  localparam int FieldW = QCap + ValW;
  localparam int FieldLenW = $clog2(FieldW + 1);
  localparam int StepW = $clog2(Steps);
  localparam int OffsetW = $clog2(BlockPixels);
  localparam int MapW = 16;

  // mode code bits in stream order, LSB first
  localparam logic [1:0] CodeXform = 2'b00;
  localparam logic [1:0] CodeDpcm = 2'b10;
  localparam logic [1:0] CodeBp = 2'b01;
  localparam logic [2:0] CodeMid = 3'b011;
  localparam logic [2:0] CodeTwo = 3'b111;

  // ===========================================================================
  // Field coding
  // ===========================================================================

  function automatic logic [FieldW-1:0] low_mask(int unsigned width);
    return ~({FieldW{1'b1}} << width);
  endfunction

  // Golomb-Rice code of one mapped value: unary quotient, a zero, then the
  // low k bits, or QCAP ones and the value in Wm bits on escape
  function automatic logic [FieldW-1:0] rice_bits(sch_val_t value, logic [KW-1:0] k, logic depth10);
    sch_val_t    quotient;
    int unsigned value_bits;
    quotient   = value >> k;
    value_bits = comp_width(0, depth10) + 4;
    if (quotient < ValW'(QCap)) begin
      return low_mask(32'(quotient)) | ((FieldW'(value) & low_mask(32'(k))) << (quotient + 1));
    end
    return low_mask(QCap) | ((FieldW'(value) & low_mask(value_bits)) << QCap);
  endfunction

  // ===========================================================================
  // Block register
  // ===========================================================================

  logic                    running;
  logic                    block_valid;
  sch_tag_t                block_tag;
  // The DPCM predictor is not coded and the lengths are only checked.
  /* verilator lint_off UNUSEDSIGNAL */
  sch_code_t               block_code;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [StepW-1:0] step_index;
  logic                    advance;
  logic                    last_advance;
  logic                    field_free;
  logic                    pack_free;
  logic                    depth10;
  int unsigned             rate;

  assign depth10      = SCH_HAS_10BIT && cfg.fmt.depth10;
  assign rate         = rate_index(depth10, cfg.fmt.bpp);
  assign advance      = block_valid && field_free;
  assign last_advance = advance && step_index == StepW'(Steps - 1);
  assign code.ready   = running && (!block_valid || last_advance);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running     <= 1'b0;
      block_valid <= 1'b0;
      step_index  <= '0;
    end else begin
      running <= 1'b1;
      if (code.valid && code.ready) begin
        block_valid <= 1'b1;
      end else if (last_advance) begin
        block_valid <= 1'b0;
      end
      if (advance) begin
        step_index <= step_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (code.valid && code.ready) begin
      block_tag  <= code.tag;
      block_code <= code.code;
    end
  end

  // ===========================================================================
  // Header chunk
  // ===========================================================================

  logic [HdrMaxBits-1:0] hdr_next;
  logic [   HdrLenW-1:0] hdr_len_next;

  always_comb begin
    hdr_next     = '0;
    hdr_len_next = '0;
    if (step_index == '0) begin
      case (block_code.mode)
        ModeXform: begin
          hdr_next     = HdrMaxBits'(CodeXform);
          hdr_len_next = HdrLenW'(2);
        end
        ModeDpcm: begin
          hdr_next     = HdrMaxBits'(CodeDpcm);
          hdr_len_next = HdrLenW'(2);
        end
        ModeBp: begin
          hdr_next     = HdrMaxBits'({block_code.offset, CodeBp});
          hdr_len_next = HdrLenW'(7);
        end
        ModeMid: begin
          hdr_next     = HdrMaxBits'(CodeMid);
          hdr_len_next = HdrLenW'(3);
        end
        default: begin
          if (block_code.two) begin
            hdr_next     = {block_code.map, 1'b1, CodeTwo};
            hdr_len_next = HdrLenW'(4 + MapW);
          end else begin
            hdr_next     = HdrMaxBits'({1'b0, CodeTwo});
            hdr_len_next = HdrLenW'(4);
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Component groups
  // ===========================================================================

  logic [FieldW-1:0]    field_bits_next  [Comps][Fields];
  logic [FieldLenW-1:0] field_len_next   [Comps][Fields];
  logic [GroupLenW-1:0] field_start_next [Comps][Fields];
  logic [GroupLenW-1:0] group_len_next   [Comps];

  always_comb begin
    for (int comp = 0; comp < Comps; comp++) begin
      for (int field = 0; field < Fields; field++) begin
        sch_val_t                  value;
        logic        [     KW-1:0] k;
        logic        [OffsetW-1:0] pixel;
        int unsigned               width;
        pixel                        = {step_index, 2'(field)};
        value                        = block_code.comp[comp].val[pixel];
        k                            = block_code.comp[comp].k[step_index];
        width                        = 0;
        field_bits_next[comp][field] = '0;
        field_len_next[comp][field]  = '0;
        case (block_code.mode)
          ModeMid: begin
            width = mid_bits(comp, rate);
            field_bits_next[comp][field] = FieldW'(value) & low_mask(width);
            field_len_next[comp][field] = FieldLenW'(width);
          end
          ModeTwo: begin
            // color 0 and, for two-color, color 1 fill group 0
            width = comp_width(comp, depth10);
            if (step_index == '0 && (field == 0 || (field == 1 && block_code.two))) begin
              field_bits_next[comp][field] = FieldW'(value) & low_mask(width);
              field_len_next[comp][field]  = FieldLenW'(width);
            end
          end
          default: begin
            field_bits_next[comp][field] = rice_bits(value, k, depth10);
            field_len_next[comp][field]  = FieldLenW'(gr_length(value, k, depth10));
          end
        endcase
      end

      field_start_next[comp][0] = '0;
      for (int field = 1; field < Fields; field++) begin
        field_start_next[comp][field] = field_start_next[comp][field-1] +
            GroupLenW'(field_len_next[comp][field-1]);
      end
      group_len_next[comp] = field_start_next[comp][Fields-1] +
          GroupLenW'(field_len_next[comp][Fields-1]);
    end
  end

  // ===========================================================================
  // Field stage
  // ===========================================================================

  logic                      field_valid;
  sch_tag_t                  field_tag;
  logic     [     StepW-1:0] field_step;
  logic     [HdrMaxBits-1:0] field_hdr;
  logic     [   HdrLenW-1:0] field_hdr_len;
  logic     [    FieldW-1:0] field_bits     [Comps] [Fields];
  logic     [ GroupLenW-1:0] field_start    [Comps] [Fields];
  logic     [ GroupLenW-1:0] field_group_len[Comps];

  assign pack_free  = !step.valid || step.ready;
  assign field_free = !field_valid || pack_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      field_valid <= 1'b0;
    end else if (field_free) begin
      field_valid <= advance;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      field_tag       <= block_tag;
      field_step      <= step_index;
      field_hdr       <= hdr_next;
      field_hdr_len   <= hdr_len_next;
      field_bits      <= field_bits_next;
      field_start     <= field_start_next;
      field_group_len <= group_len_next;
    end
  end

  // ===========================================================================
  // Packing stage
  // ===========================================================================

  logic [GroupMaxBits-1:0] packed_next[Comps];

  always_comb begin
    for (int comp = 0; comp < Comps; comp++) begin
      packed_next[comp] = '0;
      for (int field = 0; field < Fields; field++) begin
        packed_next[comp] = packed_next[comp] |
            (GroupMaxBits'(field_bits[comp][field]) << field_start[comp][field]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step.valid <= 1'b0;
    end else if (pack_free) begin
      step.valid <= field_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (field_valid && pack_free) begin
      step.tag     <= field_tag;
      step.step    <= field_step;
      step.hdr     <= field_hdr;
      step.hdr_len <= field_hdr_len;
      for (int comp = 0; comp < Comps; comp++) begin
        step.data[comp] <= packed_next[comp];
        step.len[comp]  <= field_group_len[comp];
      end
    end
  end

endmodule
