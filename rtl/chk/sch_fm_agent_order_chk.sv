// =============================================================================
// sch_fm_agent_order_chk.sv : read data order checker of the memory agent
// =============================================================================

module sch_fm_agent_order_chk
  import sch_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              rd_cmd_valid,
    input logic              rd_cmd_ready,
    input logic              rd_cmd_data,
    input logic [RdTagW-1:0] rd_cmd_tag,
    input logic              rd_r_valid,
    input logic              rd_r_ready,
    input logic              rd_r_last,
    input logic [RdTagW-1:0] rd_r_tag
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

endmodule
