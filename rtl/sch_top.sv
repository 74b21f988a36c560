// =============================================================================
// sch_top.sv : Schorl-FBC top level with flat ports
// =============================================================================

module sch_top
  import sch_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter bit SCH_HAS_BP    = 1'b1
) (
    input  logic clk,
    input  logic rst_n,
    output logic irq,

    // Pixel input
    input  logic [ BeatW-1:0] s_axis_tdata,
    input  logic [TuserW-1:0] s_axis_tuser,
    input  logic              s_axis_tvalid,
    output logic              s_axis_tready,

    // Pixel output
    output logic [ BeatW-1:0] m_axis_tdata,
    output logic [TuserW-1:0] m_axis_tuser,
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,

    // Frame memory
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

    // Configuration
    input  logic [11:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr
);

  // Candidates wired to the decision
  localparam logic [NumModes-1:0] CandPresent = SCH_HAS_BP ? 5'b11111 : 5'b11011;

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  sch_axis_if axis_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_axis_if axis_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_apb_if apb (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if enc_cfg ();
  sch_cfg_if dec_cfg ();
  sch_ctl_if ctl ();
  sch_blk_if blk (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cand_if cand_xform (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_blk_if blk_mp (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sch_nbr_if nbr_xform (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sch_nbr_if nbr_dpcm (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sch_nbr_if nbr_bp (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sch_loop_if loop (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sch_fb_if fb (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cand_if cand_bp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cand_if cand_mid (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cand_if cand_two (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_code_if chosen (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_rec_if enc_rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_rec_if dec_rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_step_if steps (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_wr_if wr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_rd_if rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_dblk_if dblk (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_pix_if dpix (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ---------------------------------------------------------------------------
  // Flat ports
  // ---------------------------------------------------------------------------
  assign axis_in.tdata   = s_axis_tdata;
  assign axis_in.tuser   = s_axis_tuser;
  assign axis_in.tvalid  = s_axis_tvalid;
  assign s_axis_tready   = axis_in.tready;

  assign m_axis_tdata    = axis_out.tdata;
  assign m_axis_tuser    = axis_out.tuser;
  assign m_axis_tvalid   = axis_out.tvalid;
  assign axis_out.tready = m_axis_tready;

  assign m_axi_awid      = axi.awid;
  assign m_axi_awaddr    = axi.awaddr;
  assign m_axi_awlen     = axi.awlen;
  assign m_axi_awsize    = axi.awsize;
  assign m_axi_awburst   = axi.awburst;
  assign m_axi_awvalid   = axi.awvalid;
  assign axi.awready     = m_axi_awready;
  assign m_axi_wdata     = axi.wdata;
  assign m_axi_wstrb     = axi.wstrb;
  assign m_axi_wlast     = axi.wlast;
  assign m_axi_wvalid    = axi.wvalid;
  assign axi.wready      = m_axi_wready;
  assign axi.bid         = m_axi_bid;
  assign axi.bresp       = m_axi_bresp;
  assign axi.bvalid      = m_axi_bvalid;
  assign m_axi_bready    = axi.bready;
  assign m_axi_arid      = axi.arid;
  assign m_axi_araddr    = axi.araddr;
  assign m_axi_arlen     = axi.arlen;
  assign m_axi_arsize    = axi.arsize;
  assign m_axi_arburst   = axi.arburst;
  assign m_axi_arvalid   = axi.arvalid;
  assign axi.arready     = m_axi_arready;
  assign axi.rid         = m_axi_rid;
  assign axi.rdata       = m_axi_rdata;
  assign axi.rresp       = m_axi_rresp;
  assign axi.rlast       = m_axi_rlast;
  assign axi.rvalid      = m_axi_rvalid;
  assign m_axi_rready    = axi.rready;

  assign apb.paddr       = paddr;
  assign apb.psel        = psel;
  assign apb.penable     = penable;
  assign apb.pwrite      = pwrite;
  assign apb.pwdata      = pwdata;
  assign apb.pstrb       = pstrb;
  assign apb.pprot       = pprot;
  assign pready          = apb.pready;
  assign prdata          = apb.prdata;
  assign pslverr         = apb.pslverr;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  sch_regs #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT),
      .SCH_HAS_BP   (SCH_HAS_BP)
  ) u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .apb    (apb.slave),
      .enc_cfg(enc_cfg.src),
      .dec_cfg(dec_cfg.src),
      .ctl    (ctl.regs),
      .irq    (irq)
  );

  // ---------------------------------------------------------------------------
  // Encoder
  // ---------------------------------------------------------------------------
  sch_ingest #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT)
  ) u_ingest (
      .clk   (clk),
      .rst_n (rst_n),
      .s_axis(axis_in.dst),
      .ctl   (ctl.ingest),
      .cfg   (enc_cfg.dst),
      .blk   (blk.src)
  );

  sch_enc_nbr #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT),
      .SCH_HAS_BP   (SCH_HAS_BP)
  ) u_enc_nbr (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (enc_cfg.dst),
      .blk  (blk.dst),
      .fb   (fb.dst),
      .xform(nbr_xform.src),
      .dpcm (nbr_dpcm.src),
      .bp   (nbr_bp.src),
      .mp   (blk_mp.src)
  );

  sch_ev_mp #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT)
  ) u_ev_mp (
      .clk  (clk),
      .rst_n(rst_n),
      .blk  (blk_mp.dst),
      .cfg  (enc_cfg.dst),
      .mid  (cand_mid.src),
      .two  (cand_two.src)
  );

  sch_ev_xform #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT)
  ) u_ev_xform (
      .clk  (clk),
      .rst_n(rst_n),
      .nbr  (nbr_xform.dst),
      .cfg  (enc_cfg.dst),
      .cand (cand_xform.src)
  );

  if (SCH_HAS_BP) begin : g_bp
    sch_ev_bp #(
        .SCH_HAS_10BIT(SCH_HAS_10BIT)
    ) u_ev_bp (
        .clk  (clk),
        .rst_n(rst_n),
        .nbr  (nbr_bp.dst),
        .cfg  (enc_cfg.dst),
        .cand (cand_bp.src)
    );
  end else begin : g_no_bp
    // the store never offers a block here, and the decision never takes one
    assign nbr_bp.ready       = 1'b0;
    assign cand_bp.valid      = 1'b0;
    assign cand_bp.tag        = '0;
    assign cand_bp.qp         = '0;
    assign cand_bp.offered    = 1'b0;
    assign cand_bp.distortion = '0;
    assign cand_bp.cost       = '0;
    assign cand_bp.code       = '0;
    assign cand_bp.recon      = '0;
  end

  sch_ev_dpcm #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT)
  ) u_ev_dpcm (
      .clk  (clk),
      .rst_n(rst_n),
      .nbr  (nbr_dpcm.dst),
      .cfg  (enc_cfg.dst),
      .loop (loop.dpcm)
  );

  sch_decide #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT),
      .SCH_HAS_BP   (SCH_HAS_BP),
      .CAND_PRESENT (CandPresent)
  ) u_decide (
      .clk  (clk),
      .rst_n(rst_n),
      .xform(cand_xform.dst),
      .bp   (cand_bp.dst),
      .mid  (cand_mid.dst),
      .two  (cand_two.dst),
      .loop (loop.decide),
      .cfg  (enc_cfg.dst),
      .code (chosen.src),
      .rec  (enc_rec.src),
      .fb   (fb.src)
  );

  sch_ent_enc #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT)
  ) u_ent_enc (
      .clk  (clk),
      .rst_n(rst_n),
      .code (chosen.dst),
      .cfg  (enc_cfg.dst),
      .step (steps.src)
  );

  sch_mux #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT)
  ) u_mux (
      .clk  (clk),
      .rst_n(rst_n),
      .step (steps.dst),
      .cfg  (enc_cfg.dst),
      .wr   (wr.src)
  );

  // ---------------------------------------------------------------------------
  // Frame memory agent
  // ---------------------------------------------------------------------------
  sch_fm_agent u_fm_agent (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr     (wr.dst),
      .rd     (rd.dst),
      .axi    (axi.master),
      .enc_cfg(enc_cfg.dst),
      .dec_cfg(dec_cfg.dst),
      .ctl    (ctl.agent)
  );

  // ---------------------------------------------------------------------------
  // Decoder
  // ---------------------------------------------------------------------------
  sch_dec_parse #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT),
      .SCH_HAS_BP   (SCH_HAS_BP)
  ) u_dec_parse (
      .clk  (clk),
      .rst_n(rst_n),
      .rd   (rd.src),
      .cfg  (dec_cfg.dst),
      .ctl  (ctl.dparse),
      .blk  (dblk.src)
  );

  sch_dec_recon #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT),
      .SCH_HAS_BP   (SCH_HAS_BP)
  ) u_dec_recon (
      .clk  (clk),
      .rst_n(rst_n),
      .blk  (dblk.dst),
      .cfg  (dec_cfg.dst),
      .ctl  (ctl.drecon),
      .pix  (dpix.src),
      .rec  (dec_rec.src)
  );

  sch_dec_out #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT)
  ) u_dec_out (
      .clk   (clk),
      .rst_n (rst_n),
      .pix   (dpix.dst),
      .cfg   (dec_cfg.dst),
      .ctl   (ctl.dout),
      .m_axis(axis_out.src)
  );

endmodule
