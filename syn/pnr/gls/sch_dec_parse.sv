// =============================================================================
// sch_dec_parse.sv : routed decoder parser behind the RTL ports
// =============================================================================

module sch_dec_parse
  import sch_pkg::*;
  import sch_dec_parse_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter bit SCH_HAS_BP    = 1'b1
) (
    input logic             clk,
    input logic             rst_n,
          sch_rd_if.src     rd,
          sch_cfg_if.dst    cfg,
          sch_ctl_if.dparse ctl,
          sch_dblk_if.src   blk
);

  logic                        cmd_valid;
  logic                        cmd_type;
  logic        [SliceIdxW-1:0] cmd_slice;
  logic        [SliceRowW-1:0] cmd_row;
  logic        [ BeatOffW-1:0] cmd_beat;
  logic        [BurstLenW-1:0] cmd_len;
  logic        [   RdTagW-1:0] cmd_tag;
  logic                        r_ready;
  logic                        dec_frame_start;
  logic                        parse_overrun;
  logic                        blk_valid;
  sch_tag_t                    blk_tag;
  logic        [      QpW-1:0] blk_qp;
  logic        [    CostW-1:0] blk_cost;
  sch_code_t                   blk_code;
  level_high_t                 blk_high;

  // The netlist was laid out with the default parameters only.
  if (!SCH_HAS_10BIT || !SCH_HAS_BP) begin : g_bad_build
    $fatal(1, "sch_dec_parse: the routed netlist holds only the default build");
  end

  sch_dec_parse_pnr u_layout (
      .clk                (clk),
      .rst_n              (rst_n),
      .rd_cmd_valid       (cmd_valid),
      .rd_cmd_ready       (rd.cmd_ready),
      .rd_cmd_type        (cmd_type),
      .rd_cmd_slice       (cmd_slice),
      .rd_cmd_row         (cmd_row),
      .rd_cmd_beat        (cmd_beat),
      .rd_cmd_len         (cmd_len),
      .rd_cmd_tag         (cmd_tag),
      .rd_r_valid         (rd.r_valid),
      .rd_r_ready         (r_ready),
      .rd_r_data          (rd.r_data),
      .rd_r_last          (rd.r_last),
      .rd_r_tag           (rd.r_tag),
      .cfg_fmt            (cfg.fmt),
      .cfg_win            (cfg.win),
      .cfg_qpt            (cfg.qpt),
      .cfg_lambda         (cfg.lambda),
      .ctl_dec_start_allow(ctl.dec_start_allow),
      .ctl_dec_frame_start(dec_frame_start),
      .ctl_parse_overrun  (parse_overrun),
      .blk_valid          (blk_valid),
      .blk_ready          (blk.ready),
      .blk_tag            (blk_tag),
      .blk_qp             (blk_qp),
      .blk_cost           (blk_cost),
      .blk_code           (blk_code),
      .blk_high           (blk_high)
  );

  // The cells switch with zero delay. The outputs are held back 1 ns, as a
  // register's clock-to-output time would, because the testbench and the
  // reconstruction RTL sample them on the rising edge.
  assign #1 rd.cmd_valid        = cmd_valid;
  assign #1 rd.cmd_type         = sch_rd_cmd_e'(cmd_type);
  assign #1 rd.cmd_slice        = cmd_slice;
  assign #1 rd.cmd_row          = cmd_row;
  assign #1 rd.cmd_beat         = cmd_beat;
  assign #1 rd.cmd_len          = cmd_len;
  assign #1 rd.cmd_tag          = cmd_tag;
  assign #1 rd.r_ready          = r_ready;
  assign #1 ctl.dec_frame_start = dec_frame_start;
  assign #1 ctl.parse_overrun   = parse_overrun;
  assign #1 blk.valid           = blk_valid;
  assign #1 blk.tag             = blk_tag;
  assign #1 blk.qp              = blk_qp;
  assign #1 blk.cost            = blk_cost;
  assign #1 blk.code            = blk_code;
  assign #1 blk.high            = blk_high;

endmodule
