// =============================================================================
// sch_mux_pnr.sv : slice multiplexer with flat ports for layout
// =============================================================================

module sch_mux_pnr
  import sch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Coded steps in
    input  logic                                        step_valid,
    output logic                                        step_ready,
    input  sch_tag_t                                    step_tag,
    input  logic     [           1:0]                   step_step,
    input  logic     [HdrMaxBits-1:0]                   step_hdr,
    input  logic     [   HdrLenW-1:0]                   step_hdr_len,
    input  logic     [           2:0][GroupMaxBits-1:0] step_data,
    input  logic     [           2:0][   GroupLenW-1:0] step_len,

    // Committed format
    input sch_fmt_t                                   cfg_fmt,
    input sch_win_t                                   cfg_win,
    input sch_qpt_t [QpTableEntries-1:0]              cfg_qpt,
    input logic     [ LambdaEntries-1:0][LambdaW-1:0] cfg_lambda,

    // Frame memory writes
    output logic                        wr_cmd_valid,
    input  logic                        wr_cmd_ready,
    output sch_wr_cmd_e                 wr_cmd_type,
    output logic        [SliceIdxW-1:0] wr_cmd_slice,
    output logic        [SliceRowW-1:0] wr_cmd_row,
    output logic        [ BeatOffW-1:0] wr_cmd_beat,
    output logic        [BurstLenW-1:0] wr_cmd_len,
    output logic                        wr_w_valid,
    input  logic                        wr_w_ready,
    output logic        [ MemDataW-1:0] wr_w_data,
    output logic        [ MemStrbW-1:0] wr_w_strb,
    output logic                        wr_w_last,
    input  logic        [  WrSlotW-1:0] wr_slot_limit
);

  sch_step_if step (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if cfg ();
  sch_wr_if wr (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Coded steps in
  assign step.valid    = step_valid;
  assign step_ready    = step.ready;
  assign step.tag      = step_tag;
  assign step.step     = step_step;
  assign step.hdr      = step_hdr;
  assign step.hdr_len  = step_hdr_len;
  assign step.data     = step_data;
  assign step.len      = step_len;

  // Committed format
  assign cfg.fmt       = cfg_fmt;
  assign cfg.win       = cfg_win;
  assign cfg.qpt       = cfg_qpt;
  assign cfg.lambda    = cfg_lambda;

  // Frame memory writes
  assign wr_cmd_valid  = wr.cmd_valid;
  assign wr.cmd_ready  = wr_cmd_ready;
  assign wr_cmd_type   = wr.cmd_type;
  assign wr_cmd_slice  = wr.cmd_slice;
  assign wr_cmd_row    = wr.cmd_row;
  assign wr_cmd_beat   = wr.cmd_beat;
  assign wr_cmd_len    = wr.cmd_len;
  assign wr_w_valid    = wr.w_valid;
  assign wr.w_ready    = wr_w_ready;
  assign wr_w_data     = wr.w_data;
  assign wr_w_strb     = wr.w_strb;
  assign wr_w_last     = wr.w_last;
  assign wr.slot_limit = wr_slot_limit;

  sch_mux u_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step.dst),
      .cfg  (cfg.dst),
      .wr   (wr.src)
  );

endmodule
