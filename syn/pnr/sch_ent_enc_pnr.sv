// =============================================================================
// sch_ent_enc_pnr.sv : entropy coder with flat ports for layout
// =============================================================================

module sch_ent_enc_pnr
  import sch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Chosen code in
    input  logic                  code_valid,
    output logic                  code_ready,
    input  sch_tag_t              code_tag,
    input  logic      [  QpW-1:0] code_qp,
    input  logic      [CostW-1:0] code_cost,
    input  sch_code_t             code_code,

    // Committed format
    input sch_fmt_t                                   cfg_fmt,
    input sch_win_t                                   cfg_win,
    input sch_qpt_t [QpTableEntries-1:0]              cfg_qpt,
    input logic     [ LambdaEntries-1:0][LambdaW-1:0] cfg_lambda,

    // Coded steps out
    output logic                                        step_valid,
    input  logic                                        step_ready,
    output sch_tag_t                                    step_tag,
    output logic     [           1:0]                   step_step,
    output logic     [HdrMaxBits-1:0]                   step_hdr,
    output logic     [   HdrLenW-1:0]                   step_hdr_len,
    output logic     [           2:0][GroupMaxBits-1:0] step_data,
    output logic     [           2:0][   GroupLenW-1:0] step_len
);

  sch_code_if code (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if cfg ();
  sch_step_if step (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Chosen code in
  assign code.valid   = code_valid;
  assign code_ready   = code.ready;
  assign code.tag     = code_tag;
  assign code.qp      = code_qp;
  assign code.cost    = code_cost;
  assign code.code    = code_code;

  // Committed format
  assign cfg.fmt      = cfg_fmt;
  assign cfg.win      = cfg_win;
  assign cfg.qpt      = cfg_qpt;
  assign cfg.lambda   = cfg_lambda;

  // Coded steps out
  assign step_valid   = step.valid;
  assign step.ready   = step_ready;
  assign step_tag     = step.tag;
  assign step_step    = step.step;
  assign step_hdr     = step.hdr;
  assign step_hdr_len = step.hdr_len;
  assign step_data    = step.data;
  assign step_len     = step.len;

  sch_ent_enc u_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .code (code.dst),
      .cfg  (cfg.dst),
      .step (step.src)
  );

endmodule
