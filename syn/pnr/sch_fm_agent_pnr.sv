// =============================================================================
// sch_fm_agent_pnr.sv : frame memory agent with flat ports for layout
// =============================================================================

module sch_fm_agent_pnr
  import sch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Encoder writes
    input  logic                        wr_cmd_valid,
    output logic                        wr_cmd_ready,
    input  sch_wr_cmd_e                 wr_cmd_type,
    input  logic        [SliceIdxW-1:0] wr_cmd_slice,
    input  logic        [SliceRowW-1:0] wr_cmd_row,
    input  logic        [ BeatOffW-1:0] wr_cmd_beat,
    input  logic        [BurstLenW-1:0] wr_cmd_len,
    input  logic                        wr_w_valid,
    output logic                        wr_w_ready,
    input  logic        [ MemDataW-1:0] wr_w_data,
    input  logic        [ MemStrbW-1:0] wr_w_strb,
    input  logic                        wr_w_last,
    output logic        [  WrSlotW-1:0] wr_slot_limit,

    // Decoder reads
    input  logic                        rd_cmd_valid,
    output logic                        rd_cmd_ready,
    input  sch_rd_cmd_e                 rd_cmd_type,
    input  logic        [SliceIdxW-1:0] rd_cmd_slice,
    input  logic        [SliceRowW-1:0] rd_cmd_row,
    input  logic        [ BeatOffW-1:0] rd_cmd_beat,
    input  logic        [BurstLenW-1:0] rd_cmd_len,
    input  logic        [   RdTagW-1:0] rd_cmd_tag,
    output logic                        rd_r_valid,
    input  logic                        rd_r_ready,
    output logic        [ MemDataW-1:0] rd_r_data,
    output logic                        rd_r_last,
    output logic        [   RdTagW-1:0] rd_r_tag,

    // AXI4 master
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

    // Committed formats
    input sch_fmt_t                                   enc_cfg_fmt,
    input sch_win_t                                   enc_cfg_win,
    input sch_qpt_t [QpTableEntries-1:0]              enc_cfg_qpt,
    input logic     [ LambdaEntries-1:0][LambdaW-1:0] enc_cfg_lambda,
    input sch_fmt_t                                   dec_cfg_fmt,
    input sch_win_t                                   dec_cfg_win,
    input sch_qpt_t [QpTableEntries-1:0]              dec_cfg_qpt,
    input logic     [ LambdaEntries-1:0][LambdaW-1:0] dec_cfg_lambda,

    // Status
    output logic ctl_enc_frame_done,
    output logic ctl_axi_wr_err,
    output logic ctl_axi_rd_err,
    output logic ctl_dec_wait
);

  sch_wr_if wr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_rd_if rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if enc_cfg ();
  sch_cfg_if dec_cfg ();
  sch_ctl_if ctl ();

  // Encoder writes
  assign wr.cmd_valid       = wr_cmd_valid;
  assign wr_cmd_ready       = wr.cmd_ready;
  assign wr.cmd_type        = wr_cmd_type;
  assign wr.cmd_slice       = wr_cmd_slice;
  assign wr.cmd_row         = wr_cmd_row;
  assign wr.cmd_beat        = wr_cmd_beat;
  assign wr.cmd_len         = wr_cmd_len;
  assign wr.w_valid         = wr_w_valid;
  assign wr_w_ready         = wr.w_ready;
  assign wr.w_data          = wr_w_data;
  assign wr.w_strb          = wr_w_strb;
  assign wr.w_last          = wr_w_last;
  assign wr_slot_limit      = wr.slot_limit;

  // Decoder reads
  assign rd.cmd_valid       = rd_cmd_valid;
  assign rd_cmd_ready       = rd.cmd_ready;
  assign rd.cmd_type        = rd_cmd_type;
  assign rd.cmd_slice       = rd_cmd_slice;
  assign rd.cmd_row         = rd_cmd_row;
  assign rd.cmd_beat        = rd_cmd_beat;
  assign rd.cmd_len         = rd_cmd_len;
  assign rd.cmd_tag         = rd_cmd_tag;
  assign rd_r_valid         = rd.r_valid;
  assign rd.r_ready         = rd_r_ready;
  assign rd_r_data          = rd.r_data;
  assign rd_r_last          = rd.r_last;
  assign rd_r_tag           = rd.r_tag;

  // AXI4 master
  assign m_axi_awid         = axi.awid;
  assign m_axi_awaddr       = axi.awaddr;
  assign m_axi_awlen        = axi.awlen;
  assign m_axi_awsize       = axi.awsize;
  assign m_axi_awburst      = axi.awburst;
  assign m_axi_awvalid      = axi.awvalid;
  assign axi.awready        = m_axi_awready;
  assign m_axi_wdata        = axi.wdata;
  assign m_axi_wstrb        = axi.wstrb;
  assign m_axi_wlast        = axi.wlast;
  assign m_axi_wvalid       = axi.wvalid;
  assign axi.wready         = m_axi_wready;
  assign axi.bid            = m_axi_bid;
  assign axi.bresp          = m_axi_bresp;
  assign axi.bvalid         = m_axi_bvalid;
  assign m_axi_bready       = axi.bready;
  assign m_axi_arid         = axi.arid;
  assign m_axi_araddr       = axi.araddr;
  assign m_axi_arlen        = axi.arlen;
  assign m_axi_arsize       = axi.arsize;
  assign m_axi_arburst      = axi.arburst;
  assign m_axi_arvalid      = axi.arvalid;
  assign axi.arready        = m_axi_arready;
  assign axi.rid            = m_axi_rid;
  assign axi.rdata          = m_axi_rdata;
  assign axi.rresp          = m_axi_rresp;
  assign axi.rlast          = m_axi_rlast;
  assign axi.rvalid         = m_axi_rvalid;
  assign m_axi_rready       = axi.rready;

  // Committed formats
  assign enc_cfg.fmt        = enc_cfg_fmt;
  assign enc_cfg.win        = enc_cfg_win;
  assign enc_cfg.qpt        = enc_cfg_qpt;
  assign enc_cfg.lambda     = enc_cfg_lambda;
  assign dec_cfg.fmt        = dec_cfg_fmt;
  assign dec_cfg.win        = dec_cfg_win;
  assign dec_cfg.qpt        = dec_cfg_qpt;
  assign dec_cfg.lambda     = dec_cfg_lambda;

  // Status
  assign ctl_enc_frame_done = ctl.enc_frame_done;
  assign ctl_axi_wr_err     = ctl.axi_wr_err;
  assign ctl_axi_rd_err     = ctl.axi_rd_err;
  assign ctl_dec_wait       = ctl.dec_wait;

  sch_fm_agent u_unit (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr     (wr.dst),
      .rd     (rd.dst),
      .axi    (axi.master),
      .enc_cfg(enc_cfg.dst),
      .dec_cfg(dec_cfg.dst),
      .ctl    (ctl.agent)
  );

endmodule
