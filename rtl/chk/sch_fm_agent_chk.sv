// =============================================================================
// sch_fm_agent_chk.sv : AXI rules and row interlock of the memory agent
// =============================================================================

module sch_fm_agent_chk
  import sch_pkg::*;
#(
    parameter int OUTSTANDING = 8,
    parameter int OPEN_ROWS   = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    // write address, data and response
    input logic [          3:0] awid,
    input logic [         31:0] awaddr,
    input logic [          7:0] awlen,
    input logic [          2:0] awsize,
    input logic [          1:0] awburst,
    input logic                 awvalid,
    input logic                 awready,
    input logic [ MemDataW-1:0] wdata,
    input logic [ MemStrbW-1:0] wstrb,
    input logic                 wlast,
    input logic                 wvalid,
    input logic                 wready,
    input logic                 bvalid,
    input logic                 bready,
    // read address and data
    input logic [          3:0] arid,
    input logic [         31:0] araddr,
    input logic [          7:0] arlen,
    input logic [          2:0] arsize,
    input logic [          1:0] arburst,
    input logic                 arvalid,
    input logic                 arready,
    input logic                 rvalid,
    input logic                 rready,
    input logic                 rlast,
    // unit side
    input logic                 wr_cmd_valid,
    input logic                 wr_cmd_ready,
    input logic                 wr_cmd_frame_end,
    input logic                 wr_cmd_write,
    input logic [          5:0] wr_slot_limit,
    input logic                 wr_w_valid,
    input logic                 wr_w_ready,
    input logic                 rd_cmd_valid,
    input logic                 rd_cmd_ready,
    input logic                 rd_r_valid,
    input logic                 rd_r_ready,
    input logic [ MemDataW-1:0] rd_r_data,
    input logic [   RdTagW-1:0] rd_r_tag,
    input logic                 rd_r_last,
    input logic                 enc_frame_done,
    input logic                 axi_wr_err,
    input logic                 axi_rd_err,
    input logic                 dec_wait,
    // open rows
    input logic [OPEN_ROWS-1:0] enc_valid,
    input logic [SliceRowW-1:0] enc_row         [OPEN_ROWS],
    input logic [OPEN_ROWS-1:0] dec_valid,
    input logic [SliceRowW-1:0] dec_row         [OPEN_ROWS],
    input logic                 enc_end_valid,
    input logic                 enc_end_taken,
    input logic                 dec_end_valid,
    input logic                 dec_end_taken
);

  localparam int COUNT_W = 8;
  localparam int LEN_DEPTH = 16;
  localparam int LEN_PTR_W = $clog2(LEN_DEPTH);
  localparam int PAGE_BEATS = 256;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  sch_hs_chk #(
      .WIDTH(32 + 8 + 4 + 3 + 2)
  ) u_aw_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(awvalid),
      .ready(awready),
      .data ({awaddr, awlen, awid, awsize, awburst})
  );

  sch_hs_chk #(
      .WIDTH(MemDataW + MemStrbW + 1)
  ) u_w_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wvalid),
      .ready(wready),
      .data ({wdata, wstrb, wlast})
  );

  sch_hs_chk #(
      .WIDTH(32 + 8 + 4 + 3 + 2)
  ) u_ar_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(arvalid),
      .ready(arready),
      .data ({araddr, arlen, arid, arsize, arburst})
  );

  sch_hs_chk #(
      .WIDTH(MemDataW + RdTagW + 1)
  ) u_r_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rd_r_valid),
      .ready(rd_r_ready),
      .data ({rd_r_data, rd_r_tag, rd_r_last})
  );

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !(bready || rready || wr_cmd_ready || wr_w_ready
      || rd_cmd_ready))
  else $error("%m: a ready output is high in reset");

  a_known :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !$isunknown(
      {
        awvalid,
        wvalid,
        arvalid,
        bready,
        rready,
        wr_cmd_ready,
        wr_w_ready,
        rd_cmd_ready,
        rd_r_valid,
        enc_frame_done,
        axi_wr_err,
        axi_rd_err,
        dec_wait
      }
  ))
  else $error("%m: control output unknown");

  a_unit_inputs_known :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !$isunknown(
      {wr_cmd_valid, wr_w_valid, rd_cmd_valid, rd_r_ready}
  ))
  else $error("%m: unit handshake input unknown");

  // ===========================================================================
  // Burst form
  // ===========================================================================

  a_aw_form :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) awvalid |-> awid == 4'd0 && awsize == 3'd4 && awburst == 2'b01 && awlen <= 8'd15 &&
      awaddr[3:0] == 4'd0)
  else $error("%m: write burst form wrong: id %0d len %0d addr %h", awid, awlen, awaddr);

  a_ar_form :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) arvalid |-> arid == 4'd1 && arsize == 3'd4 && arburst == 2'b01 && arlen <= 8'd15 &&
      araddr[3:0] == 4'd0)
  else $error("%m: read burst form wrong: id %0d len %0d addr %h", arid, arlen, araddr);

  a_aw_page :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) awvalid |-> 32'(awaddr[11:4]) + 32'(awlen) < PAGE_BEATS)
  else $error("%m: write burst at %h of %0d beats crosses 4 KB", awaddr, awlen + 1);

  a_ar_page :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) arvalid |-> 32'(araddr[11:4]) + 32'(arlen) < PAGE_BEATS)
  else $error("%m: read burst at %h of %0d beats crosses 4 KB", araddr, arlen + 1);

  // ===========================================================================
  // Outstanding bursts and write data order
  // ===========================================================================

  logic [  COUNT_W-1:0] writes_open;
  logic [  COUNT_W-1:0] reads_open;
  logic [  COUNT_W-1:0] bursts_without_data;
  logic [          7:0] lengths             [LEN_DEPTH];
  logic [LEN_PTR_W-1:0] length_head;
  logic [LEN_PTR_W-1:0] length_tail;
  logic [          7:0] beat_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_open         <= '0;
      reads_open          <= '0;
      bursts_without_data <= '0;
      length_head         <= '0;
      length_tail         <= '0;
      beat_index          <= '0;
    end else begin
      writes_open <= writes_open + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      reads_open <= reads_open + COUNT_W'(ar_fire) - COUNT_W'(r_fire && rlast);
      bursts_without_data <= bursts_without_data + COUNT_W'(aw_fire) - COUNT_W'(w_fire && wlast);
      if (aw_fire) begin
        lengths[length_tail] <= awlen;
        length_tail          <= length_tail + 1'b1;
      end
      if (w_fire) begin
        beat_index <= wlast ? '0 : beat_index + 1'b1;
        if (wlast) begin
          length_head <= length_head + 1'b1;
        end
      end
    end
  end

  a_writes_open :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) 32'(writes_open) <= OUTSTANDING)
  else $error("%m: %0d write bursts outstanding", writes_open);

  a_reads_open :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) 32'(reads_open) <= OUTSTANDING)
  else $error("%m: %0d read bursts outstanding", reads_open);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) b_fire |-> writes_open != '0)
  else $error("%m: write response with no write outstanding");

  a_r_expected :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) r_fire |-> reads_open != '0)
  else $error("%m: read data with no read outstanding");

  // A beat may only follow a burst address accepted in an earlier clock.
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wvalid |-> bursts_without_data != '0)
  else $error("%m: write data before its address was accepted");

  a_wlast_place :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wvalid |-> wlast == (beat_index == lengths[length_head]))
  else $error("%m: wlast at beat %0d of a %0d-beat burst", beat_index, lengths[length_head] + 1);

  // ===========================================================================
  // Write slot credits
  // ===========================================================================

  // The source charges two slots for every write command. The slots it then
  // counts free never exceed those without an issued burst.
  logic        [5:0] slots_charged;
  logic signed [5:0] slots_free;
  logic        [5:0] limit_before;

  assign slots_free = wr_slot_limit - slots_charged;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slots_charged <= '0;
    end else begin
      slots_charged <= slots_charged + (wr_cmd_valid && wr_cmd_ready && wr_cmd_write ? 6'd2 : 6'd0);
    end
    limit_before <= wr_slot_limit;
  end

  a_slot_limit_reset :
  assert property (@(posedge clk) !rst_n |=> 32'(wr_slot_limit) == OUTSTANDING)
  else $error("%m: slot limit %0d out of reset", wr_slot_limit);

  a_slot_limit_sound :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) int'(slots_free) + int'(writes_open) + int'(awvalid) <= OUTSTANDING)
  else $error("%m: %0d slots counted free with %0d writes open", slots_free, writes_open);

  a_slot_limit_step :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) $past(
      rst_n
  ) |-> wr_slot_limit - limit_before <= 6'd2)
  else $error("%m: slot limit moved from %0d to %0d", limit_before, wr_slot_limit);

  // ===========================================================================
  // Row interlock
  // ===========================================================================

  // The encoder and the decoder never hold the same slice row.
  logic shared_row;

  always_comb begin
    shared_row = 1'b0;
    for (int enc = 0; enc < OPEN_ROWS; enc++) begin
      for (int dec = 0; dec < OPEN_ROWS; dec++) begin
        if (enc_valid[enc] && dec_valid[dec] && enc_row[enc] == dec_row[dec]) begin
          shared_row = 1'b1;
        end
      end
    end
  end

  a_rows_disjoint :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !shared_row)
  else $error("%m: encoder and decoder both hold a slice row");

  a_enc_row_end_matches :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) enc_end_valid |-> enc_end_taken)
  else $error("%m: a write row end matches no open row in order");

  a_dec_row_end_matches :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) dec_end_valid |-> dec_end_taken)
  else $error("%m: a read row end matches no open row in order");

  // ===========================================================================
  // Frame completion
  // ===========================================================================

  // Every enc_frame_done answers one WrFrameEnd taken earlier.
  logic [3:0] frames_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames_open <= '0;
    end else begin
      frames_open <= frames_open + 4'(wr_cmd_valid && wr_cmd_ready && wr_cmd_frame_end)
          - 4'(enc_frame_done);
    end
  end

  a_frame_done_answers_end :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) enc_frame_done |-> frames_open != '0)
  else $error("%m: enc_frame_done without an open WrFrameEnd");

endmodule
