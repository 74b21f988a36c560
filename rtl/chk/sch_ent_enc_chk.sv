// =============================================================================
// sch_ent_enc_chk.sv : block coder length, range and step checker
// =============================================================================

module sch_ent_enc_chk
  import sch_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1
) (
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic                                                        fmt_depth10,
    input logic      [           3:0]                                  fmt_bpp,
    input logic                                                        code_valid,
    input logic                                                        code_ready,
    input sch_tag_t                                                    code_tag,
    input logic      [       QpW-1:0]                                  code_qp,
    input logic      [     CostW-1:0]                                  code_cost,
    input sch_code_t                                                   code_code,
    input logic                                                        advance,
    input logic      [           1:0]                                  step_index,
    input logic      [   HdrLenW-1:0]                                  block_hdr_len,
    input logic      [           2:0][             3:0][GroupLenW-1:0] block_group_len,
    input logic      [   HdrLenW-1:0]                                  hdr_len_next,
    input logic      [ GroupLenW-1:0]                                  group_len_next [3],
    input logic                                                        step_valid,
    input logic                                                        step_ready,
    input sch_tag_t                                                    step_tag,
    input logic      [           1:0]                                  step_step,
    input logic      [HdrMaxBits-1:0]                                  step_hdr,
    input logic      [   HdrLenW-1:0]                                  step_hdr_len,
    input logic      [           2:0][GroupMaxBits-1:0]                step_data,
    input logic      [           2:0][   GroupLenW-1:0]                step_len
);

  localparam int Comps = 3;
  localparam int CodeDataW = $bits(sch_tag_t) + QpW + CostW + $bits(sch_code_t);
  localparam int StepDataW = $bits(
      sch_tag_t
  ) + 2 + HdrMaxBits + HdrLenW + Comps * (GroupMaxBits + GroupLenW);

  logic depth10;
  assign depth10 = SCH_HAS_10BIT && fmt_depth10;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  sch_hs_chk #(
      .WIDTH(CodeDataW)
  ) u_code_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(code_valid),
      .ready(code_ready),
      .data ({code_tag, code_qp, code_cost, code_code})
  );

  sch_hs_chk #(
      .WIDTH(StepDataW)
  ) u_step_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(step_valid),
      .ready(step_ready),
      .data ({step_tag, step_step, step_hdr, step_hdr_len, step_data, step_len})
  );

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !code_ready)
  else $error("%m: code ready high in reset");

  // ===========================================================================
  // Incoming code
  // ===========================================================================

  // Every value fits the width the format gives it, and every k is at most
  // N + 3. The lengths and header fields of the code are not looked at.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit code_in_range(sch_code_t code_value, logic deep, logic [3:0] bpp);
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned rate;
    int unsigned width;
    logic [KW-1:0] k_max;
    rate  = rate_index(deep, bpp);
    k_max = KW'(comp_width(0, deep) + 3);
    for (int comp = 0; comp < Comps; comp++) begin
      for (int pixel = 0; pixel < BlockPixels; pixel++) begin
        case (code_value.mode)
          ModeMid: width = mid_bits(comp, rate);
          ModeTwo:
          width = (pixel == 0 || (pixel == 1 && code_value.two)) ? comp_width(comp, deep) : ValW;
          default: width = comp_width(0, deep) + 4;
        endcase
        if (width < ValW && (code_value.comp[comp].val[pixel] >> width) != '0) begin
          return 1'b0;
        end
      end
      if (code_value.mode inside {ModeXform, ModeDpcm, ModeBp}) begin
        for (int group = 0; group < 4; group++) begin
          if (code_value.comp[comp].k[group] > k_max) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  a_mode_known :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) code_valid |-> code_code.mode inside {ModeXform, ModeDpcm, ModeBp, ModeMid, ModeTwo})
  else $error("%m: unknown mode %0d", code_code.mode);

  a_code_in_range :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) code_valid |-> code_in_range(
      code_code, depth10, fmt_bpp
  ))
  else $error("%m: value or k outside its range for mode %0d", code_code.mode);

  // ===========================================================================
  // Lengths against the code
  // ===========================================================================

  a_hdr_len :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) advance && step_index == '0 |-> hdr_len_next == block_hdr_len)
  else $error("%m: header of %0d bits, code says %0d", hdr_len_next, block_hdr_len);

  for (genvar comp = 0; comp < Comps; comp++) begin : g_comp

    a_group_len :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) advance |-> group_len_next[comp] == block_group_len[comp][step_index])
    else
      $error(
          "%m: component %0d group %0d of %0d bits, code says %0d",
          comp,
          step_index,
          group_len_next[comp],
          block_group_len[comp][step_index]
      );

    a_group_clean :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) step_valid |-> 32'(step_len[comp]) <= GroupMaxBits &&
        (step_data[comp] >> step_len[comp]) == '0)
    else $error("%m: component %0d data past its %0d bits", comp, step_len[comp]);
  end

  a_hdr_clean :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) step_valid |-> 32'(step_hdr_len) <= HdrMaxBits && (step_hdr >> step_hdr_len) == '0 &&
      (step_step == '0 || step_hdr_len == '0))
  else $error("%m: header of %0d bits in step %0d", step_hdr_len, step_step);

  // ===========================================================================
  // Step order
  // ===========================================================================

  logic     [1:0] next_step;
  sch_tag_t       first_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_step <= '0;
    end else if (step_valid && step_ready) begin
      next_step <= next_step + 1'b1;
      if (step_step == '0) begin
        first_tag <= step_tag;
      end
    end
  end

  a_step_order :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) step_valid |-> step_step == next_step)
  else $error("%m: step %0d, expected %0d", step_step, next_step);

  a_step_tag :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) step_valid && step_step != '0 |-> step_tag == first_tag)
  else $error("%m: tag changed inside a block");

endmodule
