// =============================================================================
// sch_top.sv : synthesized whole design behind the RTL ports
// =============================================================================

module sch_top #(
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter bit SCH_HAS_BP    = 1'b1
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic         irq,
    input  logic [119:0] s_axis_tdata,
    input  logic [  1:0] s_axis_tuser,
    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    output logic [119:0] m_axis_tdata,
    output logic [  1:0] m_axis_tuser,
    output logic         m_axis_tvalid,
    input  logic         m_axis_tready,
    output logic [  3:0] m_axi_awid,
    output logic [ 31:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [127:0] m_axi_wdata,
    output logic [ 15:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    output logic [  3:0] m_axi_arid,
    output logic [ 31:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    input  logic [  3:0] m_axi_rid,
    input  logic [127:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready,
    input  logic [ 11:0] paddr,
    input  logic         psel,
    input  logic         penable,
    input  logic         pwrite,
    input  logic [ 31:0] pwdata,
    input  logic [  3:0] pstrb,
    input  logic [  2:0] pprot,
    output logic         pready,
    output logic [ 31:0] prdata,
    output logic         pslverr
);

  logic         irq_gate;
  logic         s_axis_tready_gate;
  logic [119:0] m_axis_tdata_gate;
  logic [  1:0] m_axis_tuser_gate;
  logic         m_axis_tvalid_gate;
  logic [  3:0] m_axi_awid_gate;
  logic [ 31:0] m_axi_awaddr_gate;
  logic [  7:0] m_axi_awlen_gate;
  logic [  2:0] m_axi_awsize_gate;
  logic [  1:0] m_axi_awburst_gate;
  logic         m_axi_awvalid_gate;
  logic [127:0] m_axi_wdata_gate;
  logic [ 15:0] m_axi_wstrb_gate;
  logic         m_axi_wlast_gate;
  logic         m_axi_wvalid_gate;
  logic         m_axi_bready_gate;
  logic [  3:0] m_axi_arid_gate;
  logic [ 31:0] m_axi_araddr_gate;
  logic [  7:0] m_axi_arlen_gate;
  logic [  2:0] m_axi_arsize_gate;
  logic [  1:0] m_axi_arburst_gate;
  logic         m_axi_arvalid_gate;
  logic         m_axi_rready_gate;
  logic         pready_gate;
  logic [ 31:0] prdata_gate;
  logic         pslverr_gate;

  // The netlist holds the default build only.
  if (!SCH_HAS_10BIT || !SCH_HAS_BP) begin : g_bad_build
    $fatal(1, "sch_top: the synthesized netlist holds only the default build");
  end

  sch_top_netlist u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .irq          (irq_gate),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready_gate),
      .m_axis_tdata (m_axis_tdata_gate),
      .m_axis_tuser (m_axis_tuser_gate),
      .m_axis_tvalid(m_axis_tvalid_gate),
      .m_axis_tready(m_axis_tready),
      .m_axi_awid   (m_axi_awid_gate),
      .m_axi_awaddr (m_axi_awaddr_gate),
      .m_axi_awlen  (m_axi_awlen_gate),
      .m_axi_awsize (m_axi_awsize_gate),
      .m_axi_awburst(m_axi_awburst_gate),
      .m_axi_awvalid(m_axi_awvalid_gate),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata_gate),
      .m_axi_wstrb  (m_axi_wstrb_gate),
      .m_axi_wlast  (m_axi_wlast_gate),
      .m_axi_wvalid (m_axi_wvalid_gate),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready_gate),
      .m_axi_arid   (m_axi_arid_gate),
      .m_axi_araddr (m_axi_araddr_gate),
      .m_axi_arlen  (m_axi_arlen_gate),
      .m_axi_arsize (m_axi_arsize_gate),
      .m_axi_arburst(m_axi_arburst_gate),
      .m_axi_arvalid(m_axi_arvalid_gate),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready_gate),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready_gate),
      .prdata       (prdata_gate),
      .pslverr      (pslverr_gate)
  );

  // The cells switch with zero delay. The outputs are held back 1 ns, as a
  // register's clock-to-output time would, because the testbench samples
  // them on the rising edge.
  assign #1 irq           = irq_gate;
  assign #1 s_axis_tready = s_axis_tready_gate;
  assign #1 m_axis_tdata  = m_axis_tdata_gate;
  assign #1 m_axis_tuser  = m_axis_tuser_gate;
  assign #1 m_axis_tvalid = m_axis_tvalid_gate;
  assign #1 m_axi_awid    = m_axi_awid_gate;
  assign #1 m_axi_awaddr  = m_axi_awaddr_gate;
  assign #1 m_axi_awlen   = m_axi_awlen_gate;
  assign #1 m_axi_awsize  = m_axi_awsize_gate;
  assign #1 m_axi_awburst = m_axi_awburst_gate;
  assign #1 m_axi_awvalid = m_axi_awvalid_gate;
  assign #1 m_axi_wdata   = m_axi_wdata_gate;
  assign #1 m_axi_wstrb   = m_axi_wstrb_gate;
  assign #1 m_axi_wlast   = m_axi_wlast_gate;
  assign #1 m_axi_wvalid  = m_axi_wvalid_gate;
  assign #1 m_axi_bready  = m_axi_bready_gate;
  assign #1 m_axi_arid    = m_axi_arid_gate;
  assign #1 m_axi_araddr  = m_axi_araddr_gate;
  assign #1 m_axi_arlen   = m_axi_arlen_gate;
  assign #1 m_axi_arsize  = m_axi_arsize_gate;
  assign #1 m_axi_arburst = m_axi_arburst_gate;
  assign #1 m_axi_arvalid = m_axi_arvalid_gate;
  assign #1 m_axi_rready  = m_axi_rready_gate;
  assign #1 pready        = pready_gate;
  assign #1 prdata        = prdata_gate;
  assign #1 pslverr       = pslverr_gate;

endmodule
