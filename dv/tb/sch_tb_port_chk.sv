// =============================================================================
// sch_tb_port_chk.sv : protocol assertions on the ports of sch_top
// =============================================================================

module sch_tb_port_chk
  import sch_tb_dpi_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         irq,
    input logic         s_axis_tready,
    input logic [119:0] m_axis_tdata,
    input logic [  1:0] m_axis_tuser,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic [  3:0] m_axi_awid,
    input logic [ 31:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [127:0] m_axi_wdata,
    input logic [ 15:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_arid,
    input logic [ 31:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic         m_axi_rready,
    input logic         psel,
    input logic         pready,
    input logic [ 31:0] prdata,
    input logic         pslverr
);

  logic [  8:0] handshakes;
  logic [ 48:0] aw_payload;
  logic [ 48:0] ar_payload;
  logic [144:0] w_payload;
  logic [121:0] m_axis_payload;

  assign handshakes = {
    s_axis_tready,
    m_axis_tvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    pready,
    irq
  };
  assign aw_payload = {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst};
  assign ar_payload = {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst};
  assign w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
  assign m_axis_payload = {m_axis_tdata, m_axis_tuser};

  localparam string OutputNames[9] = '{
      "irq",
      "pready",
      "m_axi_rready",
      "m_axi_arvalid",
      "m_axi_bready",
      "m_axi_wvalid",
      "m_axi_awvalid",
      "m_axis_tvalid",
      "s_axis_tready"
  };

  function automatic string quiet_failure(string place, logic [8:0] value);
    string text;
    text = {"valid, ready or irq output not low ", place, " in reset:"};
    for (int index = 8; index >= 0; index--) begin
      if (value[index] !== 1'b0)
        text = $sformatf("%s %s=%b", text, OutputNames[index], value[index]);
    end
    return text;
  endfunction

  // ===========================================================================
  // Quiet in reset
  // ===========================================================================

  // The outputs are sampled before the rising edge, as a sink takes them, and
  // at the falling edge, so a flop that still shows its value from before
  // rst_n fell is caught in the first clock of a reset.
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> handshakes == '0)
  else tb_fail(quiet_failure("at a clock edge", $sampled(handshakes)));

  a_quiet_mid_clock :
  assert property (@(negedge clk) !rst_n |-> handshakes == '0)
  else tb_fail(quiet_failure("inside a clock", $sampled(handshakes)));

  // ===========================================================================
  // Known values out of reset
  // ===========================================================================

  a_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(handshakes))
  else tb_fail("a valid, ready or irq output is unknown");

  a_pready :
  assert property (@(posedge clk) rst_n |-> pready)
  else tb_fail("pready is low outside reset");

  a_apb_known :
  assert property (@(posedge clk) rst_n && psel |-> !$isunknown({prdata, pslverr}))
  else tb_fail("prdata or pslverr is unknown during an access");

  // ===========================================================================
  // Valid held until ready, payload stable
  // ===========================================================================

  // Each antecedent samples rst_n as well, because the disable condition
  // already sees rst_n high again at the edge that ends a one-clock reset. An
  // attempt started there would judge the reset state against the state from
  // before the reset.
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      aw_payload
  ))
  else tb_fail("AW valid or payload changed before ready");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      w_payload
  ))
  else tb_fail("W valid or payload changed before ready");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      ar_payload
  ))
  else tb_fail("AR valid or payload changed before ready");

  a_m_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_payload
  ))
  else tb_fail("m_axis valid or payload changed before ready");

  a_aw_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> !$isunknown(aw_payload))
  else tb_fail("AW payload unknown while valid");

  a_ar_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> !$isunknown(ar_payload))
  else tb_fail("AR payload unknown while valid");

  a_w_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> !$isunknown(
      {m_axi_wstrb, m_axi_wlast}
  ))
  else tb_fail("W strobes or last unknown while valid");

  a_m_axis_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      m_axis_payload
  ))
  else tb_fail("m_axis payload unknown while valid");

endmodule
