// =============================================================================
// sch_fm_agent_order_chk.sv : read order and row passing checker of the agent
// =============================================================================

module sch_fm_agent_order_chk
  import sch_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 rd_cmd_valid,
    input logic                 rd_cmd_ready,
    input logic                 rd_cmd_data,
    input logic [   RdTagW-1:0] rd_cmd_tag,
    input logic                 rd_r_valid,
    input logic                 rd_r_ready,
    input logic                 rd_r_last,
    input logic [   RdTagW-1:0] rd_r_tag,
    // commands passing the interlock
    input logic                 wr_passes,
    input logic [SliceRowW-1:0] wr_row,
    input logic                 rd_passes,
    input logic [SliceRowW-1:0] rd_row,
    input logic                 enc_has_rd_row,
    input logic                 dec_has_wr_row
);

  localparam int TrackDepth = 31;
  localparam int LevelWidth = $clog2(TrackDepth + 1);

  logic                  tracking;
  logic [LevelWidth-1:0] ahead;
  logic [    RdTagW-1:0] tag;
  logic [LevelWidth-1:0] level;

  // Every read command that finds the tracker free is tracked.
  sch_fifo_track #(
      .WIDTH(RdTagW),
      .DEPTH(TrackDepth)
  ) u_track (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (rd_cmd_valid && rd_cmd_ready && rd_cmd_data),
      .pop     (rd_r_valid && rd_r_ready && rd_r_last),
      .in_data (rd_cmd_tag),
      .pick    (1'b1),
      .tracking(tracking),
      .ahead   (ahead),
      .data    (tag),
      .level   (level)
  );

  // ===========================================================================
  // Read data against its command
  // ===========================================================================

  a_r_after_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) rd_r_valid |-> level != '0)
  else $error("%m: read data with no read command open");

  a_r_tag :
  assert property (@(posedge clk) disable iff (!rst_n) rd_r_valid && tracking && ahead == '0
      |-> rd_r_tag == tag)
  else $error("%m: read data tag %0d, command tag %0d", rd_r_tag, tag);

  // ===========================================================================
  // Rows passing the interlock
  // ===========================================================================

  a_read_row_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) rd_passes |-> !enc_has_rd_row)
  else $error("%m: read of slice row %0d passed while the encoder holds it", rd_row);

  a_write_row_not_read :
  assert property (@(posedge clk) disable iff (!rst_n) wr_passes |-> !dec_has_wr_row)
  else $error("%m: write of slice row %0d passed while the decoder holds it", wr_row);

  a_one_row_one_side :
  assert property (@(posedge clk) disable iff (!rst_n) wr_passes && rd_passes |-> wr_row != rd_row)
  else $error("%m: write and read of slice row %0d passed in one clock", wr_row);

endmodule
