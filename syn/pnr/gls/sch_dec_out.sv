// =============================================================================
// sch_dec_out.sv : routed decoder output stage behind the RTL ports
// =============================================================================

module sch_dec_out
  import sch_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1
) (
    input logic           clk,
    input logic           rst_n,
          sch_pix_if.dst  pix,
          sch_cfg_if.dst  cfg,
          sch_ctl_if.dout ctl,
          sch_axis_if.src m_axis
);

  logic              pix_ready;
  logic              dec_frame_done;
  logic [ BeatW-1:0] tdata;
  logic [TuserW-1:0] tuser;
  logic              tvalid;

  // The netlist was laid out with the default parameters only.
  if (!SCH_HAS_10BIT) begin : g_bad_build
    $fatal(1, "sch_dec_out: the routed netlist holds only the default build");
  end

  sch_dec_out_pnr u_layout (
      .clk               (clk),
      .rst_n             (rst_n),
      .pix_valid         (pix.valid),
      .pix_ready         (pix_ready),
      .pix_tag           (pix.tag),
      .pix_pix           (pix.pix),
      .cfg_fmt           (cfg.fmt),
      .cfg_win           (cfg.win),
      .cfg_qpt           (cfg.qpt),
      .cfg_lambda        (cfg.lambda),
      .ctl_dec_frame_done(dec_frame_done),
      .m_axis_tdata      (tdata),
      .m_axis_tuser      (tuser),
      .m_axis_tvalid     (tvalid),
      .m_axis_tready     (m_axis.tready)
  );

  // The cells switch with zero delay. The outputs are held back 1 ns, as a
  // register's clock-to-output time would, because the testbench samples
  // them on the rising edge.
  assign #1 pix.ready          = pix_ready;
  assign #1 ctl.dec_frame_done = dec_frame_done;
  assign #1 m_axis.tdata       = tdata;
  assign #1 m_axis.tuser       = tuser;
  assign #1 m_axis.tvalid      = tvalid;

endmodule
