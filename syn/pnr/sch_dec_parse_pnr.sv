// =============================================================================
// sch_dec_parse_pnr.sv : decoder parser with flat ports for layout
// =============================================================================

module sch_dec_parse_pnr
  import sch_pkg::*;
  import sch_dec_parse_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame memory reads
    output logic                        rd_cmd_valid,
    input  logic                        rd_cmd_ready,
    output sch_rd_cmd_e                 rd_cmd_type,
    output logic        [SliceIdxW-1:0] rd_cmd_slice,
    output logic        [SliceRowW-1:0] rd_cmd_row,
    output logic        [ BeatOffW-1:0] rd_cmd_beat,
    output logic        [BurstLenW-1:0] rd_cmd_len,
    output logic        [   RdTagW-1:0] rd_cmd_tag,
    input  logic                        rd_r_valid,
    output logic                        rd_r_ready,
    input  logic        [ MemDataW-1:0] rd_r_data,
    input  logic                        rd_r_last,
    input  logic        [   RdTagW-1:0] rd_r_tag,

    // Committed format
    input sch_fmt_t                                   cfg_fmt,
    input sch_win_t                                   cfg_win,
    input sch_qpt_t [QpTableEntries-1:0]              cfg_qpt,
    input logic     [ LambdaEntries-1:0][LambdaW-1:0] cfg_lambda,

    // Control and status
    input  logic ctl_dec_start_allow,
    output logic ctl_dec_frame_start,
    output logic ctl_parse_overrun,

    // Parsed blocks out
    output logic                    blk_valid,
    input  logic                    blk_ready,
    output sch_tag_t                blk_tag,
    output logic        [  QpW-1:0] blk_qp,
    output logic        [CostW-1:0] blk_cost,
    output sch_code_t               blk_code,
    output level_high_t             blk_high
);

  sch_rd_if rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if cfg ();
  sch_ctl_if ctl ();
  sch_dblk_if blk (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Frame memory reads
  assign rd_cmd_valid        = rd.cmd_valid;
  assign rd.cmd_ready        = rd_cmd_ready;
  assign rd_cmd_type         = rd.cmd_type;
  assign rd_cmd_slice        = rd.cmd_slice;
  assign rd_cmd_row          = rd.cmd_row;
  assign rd_cmd_beat         = rd.cmd_beat;
  assign rd_cmd_len          = rd.cmd_len;
  assign rd_cmd_tag          = rd.cmd_tag;
  assign rd.r_valid          = rd_r_valid;
  assign rd_r_ready          = rd.r_ready;
  assign rd.r_data           = rd_r_data;
  assign rd.r_last           = rd_r_last;
  assign rd.r_tag            = rd_r_tag;

  // Committed format
  assign cfg.fmt             = cfg_fmt;
  assign cfg.win             = cfg_win;
  assign cfg.qpt             = cfg_qpt;
  assign cfg.lambda          = cfg_lambda;

  // Control and status
  assign ctl.dec_start_allow = ctl_dec_start_allow;
  assign ctl_dec_frame_start = ctl.dec_frame_start;
  assign ctl_parse_overrun   = ctl.parse_overrun;

  // Parsed blocks out
  assign blk_valid           = blk.valid;
  assign blk.ready           = blk_ready;
  assign blk_tag             = blk.tag;
  assign blk_qp              = blk.qp;
  assign blk_cost            = blk.cost;
  assign blk_code            = blk.code;
  assign blk_high            = blk.high;

  sch_dec_parse u_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .rd   (rd.src),
      .cfg  (cfg.dst),
      .ctl  (ctl.dparse),
      .blk  (blk.src)
  );

endmodule
