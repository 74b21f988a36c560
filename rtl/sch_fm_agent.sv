// =============================================================================
// sch_fm_agent.sv : frame memory agent with row ordering interlock
// =============================================================================

module sch_fm_agent
  import sch_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          sch_wr_if.dst     wr,
          sch_rd_if.dst     rd,
          sch_axi_if.master axi,
          sch_cfg_if.dst    enc_cfg,
          sch_cfg_if.dst    dec_cfg,
          sch_ctl_if.agent  ctl
);

  localparam int SEQ_W = 8;
  localparam int OUTSTANDING = 8;
  localparam int OPEN_ROWS = 4;

  // ===========================================================================
  // Write and read paths
  // ===========================================================================

  logic                 wr_head_valid;
  logic                 wr_head_data;
  logic [SliceRowW-1:0] wr_head_row;
  logic                 wr_head_hold;
  logic                 wr_head_taken;
  logic                 wr_end_valid;
  logic [SliceRowW-1:0] wr_end_row;
  logic [    SEQ_W-1:0] wr_end_seq;
  logic [    SEQ_W-1:0] wr_done_count;
  logic                 frame_done;
  logic                 wr_error;

  logic                 rd_head_valid;
  logic                 rd_head_data;
  logic [SliceRowW-1:0] rd_head_row;
  logic                 rd_head_hold;
  logic                 rd_head_taken;
  logic                 rd_end_valid;
  logic [SliceRowW-1:0] rd_end_row;
  logic [    SEQ_W-1:0] rd_end_seq;
  logic [    SEQ_W-1:0] rd_done_count;
  logic                 rd_error;

  sch_fm_agent_wr #(
      .SEQ_W      (SEQ_W),
      .OUTSTANDING(OUTSTANDING)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr           (wr),
      .axi          (axi),
      .base_beats   (enc_cfg.fmt.fm_base[31:4]),
      .slice_beats  (enc_cfg.fmt.slice_beats),
      .head_valid   (wr_head_valid),
      .head_data    (wr_head_data),
      .head_row     (wr_head_row),
      .head_hold    (wr_head_hold),
      .head_taken   (wr_head_taken),
      .row_end_valid(wr_end_valid),
      .row_end_row  (wr_end_row),
      .row_end_seq  (wr_end_seq),
      .done_count   (wr_done_count),
      .frame_done   (frame_done),
      .wr_error     (wr_error)
  );

  sch_fm_agent_rd #(
      .SEQ_W      (SEQ_W),
      .OUTSTANDING(OUTSTANDING)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd           (rd),
      .axi          (axi),
      .base_beats   (dec_cfg.fmt.fm_base[31:4]),
      .slice_beats  (dec_cfg.fmt.slice_beats),
      .head_valid   (rd_head_valid),
      .head_data    (rd_head_data),
      .head_row     (rd_head_row),
      .head_hold    (rd_head_hold),
      .head_taken   (rd_head_taken),
      .row_end_valid(rd_end_valid),
      .row_end_row  (rd_end_row),
      .row_end_seq  (rd_end_seq),
      .done_count   (rd_done_count),
      .rd_error     (rd_error)
  );

  // ===========================================================================
  // Open rows
  // ===========================================================================

  logic enc_open;
  logic enc_full;
  logic enc_has_wr_row;
  logic enc_has_rd_row;
  logic dec_open;
  logic dec_full;
  logic dec_has_wr_row;
  logic dec_has_rd_row;

  sch_fm_agent_rows #(
      .DEPTH(OPEN_ROWS),
      .SEQ_W(SEQ_W)
  ) u_enc_rows (
      .clk       (clk),
      .rst_n     (rst_n),
      .open_valid(enc_open),
      .open_row  (wr_head_row),
      .full      (enc_full),
      .end_valid (wr_end_valid),
      .end_row   (wr_end_row),
      .end_seq   (wr_end_seq),
      .done_count(wr_done_count),
      .write_row (wr_head_row),
      .write_hit (enc_has_wr_row),
      .read_row  (rd_head_row),
      .read_hit  (enc_has_rd_row)
  );

  sch_fm_agent_rows #(
      .DEPTH(OPEN_ROWS),
      .SEQ_W(SEQ_W)
  ) u_dec_rows (
      .clk       (clk),
      .rst_n     (rst_n),
      .open_valid(dec_open),
      .open_row  (rd_head_row),
      .full      (dec_full),
      .end_valid (rd_end_valid),
      .end_row   (rd_end_row),
      .end_seq   (rd_end_seq),
      .done_count(rd_done_count),
      .write_row (wr_head_row),
      .write_hit (dec_has_wr_row),
      .read_row  (rd_head_row),
      .read_hit  (dec_has_rd_row)
  );

  // ===========================================================================
  // Interlock
  // ===========================================================================

  // A write that starts a row waits while the decoder is in the row, and a
  // read that enters a row waits while the encoder has the row open. When
  // both would claim the same row in one clock the read goes first.
  logic wr_starts;
  logic rd_enters;
  logic rd_blocked;
  logic rd_claims_wr_row;

  assign wr_starts = wr_head_valid && wr_head_data && !enc_has_wr_row;
  assign rd_enters = rd_head_valid && rd_head_data && !dec_has_rd_row;
  assign rd_blocked = rd_enters && enc_has_rd_row;
  assign rd_claims_wr_row = rd_enters && !enc_has_rd_row && rd_head_row == wr_head_row;

  assign wr_head_hold = wr_starts && (dec_has_wr_row || rd_claims_wr_row || enc_full);
  assign rd_head_hold = rd_enters && (enc_has_rd_row || dec_full);

  assign enc_open = wr_starts && wr_head_taken;
  assign dec_open = rd_enters && rd_head_taken;

  // ===========================================================================
  // Events
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl.dec_wait <= 1'b0;
    end else begin
      ctl.dec_wait <= rd_blocked;
    end
  end

  assign ctl.enc_frame_done = frame_done;
  assign ctl.axi_wr_err = wr_error;
  assign ctl.axi_rd_err = rd_error;

endmodule
