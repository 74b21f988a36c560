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
    input logic                 dec_has_wr_row,
    // write commands and their bursts
    input logic                 wr_cmd_fire,
    input logic [SliceIdxW-1:0] wr_cmd_slice,
    input logic [ BeatOffW-1:0] wr_cmd_beat,
    input logic [BurstLenW-1:0] wr_cmd_len,
    input logic [         27:0] base_beats,
    input logic [ BeatOffW-1:0] slice_beats,
    input logic                 aw_fire,
    input logic                 awvalid,
    input logic [         27:0] aw_beat,
    input logic [          7:0] awlen,
    input logic                 aw_cmd_last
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
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) rd_r_valid |-> level != '0)
  else $error("%m: read data with no read command open");

  a_r_tag :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rd_r_valid && tracking && ahead == '0 |-> rd_r_tag == tag)
  else $error("%m: read data tag %0d, command tag %0d", rd_r_tag, tag);

  // ===========================================================================
  // Rows passing the interlock
  // ===========================================================================

  a_read_row_not_written :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) rd_passes |-> !enc_has_rd_row)
  else $error("%m: read of slice row %0d passed while the encoder holds it", rd_row);

  a_write_row_not_read :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) wr_passes |-> !dec_has_wr_row)
  else $error("%m: write of slice row %0d passed while the decoder holds it", wr_row);

  a_one_row_one_side :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wr_passes && rd_passes |-> wr_row != rd_row)
  else $error("%m: write and read of slice row %0d passed in one clock", wr_row);

  // ===========================================================================
  // Burst addresses
  // ===========================================================================

  // The slice region is taken from the configuration when the tracked command
  // is accepted, since the agent reads it a few clocks later.
  localparam int CmdBits = SliceIdxW + BeatOffW + BurstLenW;

  logic                  cmd_tracking;
  logic [LevelWidth-1:0] cmd_ahead;
  logic [   CmdBits-1:0] cmd_bits;
  logic [LevelWidth-1:0] cmd_level;
  logic [ SliceIdxW-1:0] cmd_slice;
  logic [  BeatOffW-1:0] cmd_beat;
  logic [ BurstLenW-1:0] cmd_len;
  logic                  cmd_taken;
  logic                  at_head;
  logic                  mid;
  logic [          27:0] next_beat;
  logic [ BurstLenW-1:0] remaining;
  logic [          27:0] slice_start;
  logic [  BeatOffW-1:0] region_beats;
  logic [          27:0] burst_start;
  logic [          27:0] burst_offset;

  sch_fifo_track #(
      .WIDTH(CmdBits),
      .DEPTH(TrackDepth)
  ) u_cmd_track (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (wr_cmd_fire),
      .pop     (aw_fire && aw_cmd_last),
      .in_data ({wr_cmd_slice, wr_cmd_beat, wr_cmd_len}),
      .pick    (1'b1),
      .tracking(cmd_tracking),
      .ahead   (cmd_ahead),
      .data    (cmd_bits),
      .level   (cmd_level)
  );

  assign {cmd_slice, cmd_beat, cmd_len} = cmd_bits;
  assign at_head = cmd_tracking && cmd_ahead == '0;
  assign burst_start = aw_beat;
  assign burst_offset = burst_start - slice_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_taken <= 1'b0;
      mid       <= 1'b0;
    end else begin
      cmd_taken <= wr_cmd_fire && (!cmd_tracking || aw_fire && aw_cmd_last && cmd_ahead == '0);
      if (at_head && aw_fire) begin
        mid       <= !aw_cmd_last;
        next_beat <= burst_start + 28'(awlen) + 28'd1;
        remaining <= cmd_len - BurstLenW'(awlen) - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_taken) begin
      slice_start  <= base_beats + 28'(cmd_slice) * 28'(slice_beats);
      region_beats <= slice_beats;
    end
  end

  a_cmd_inside :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_tracking |-> cmd_ahead < cmd_level)
  else $error("%m: tracked write command lost, %0d ahead of %0d", cmd_ahead, cmd_level);

  a_first_address :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) at_head && awvalid && !mid && !cmd_taken |-> burst_offset == 28'(cmd_beat))
  else
    $error(
        "%m: burst at beat %h, command at beat %0d of slice %0d", burst_start, cmd_beat, cmd_slice
    );

  a_second_address :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) at_head && awvalid &&
      mid |-> burst_start == next_beat && aw_cmd_last && awlen == 8'(remaining))
  else
    $error(
        "%m: second burst at beat %h of %0d beats, expected %h of %0d",
        burst_start,
        awlen + 1,
        next_beat,
        remaining + 1
    );

  a_lengths :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) at_head && awvalid && !mid |-> (aw_cmd_last ? awlen == 8'(cmd_len) : awlen < 8'(cmd_len)))
  else $error("%m: burst of %0d beats for a command of %0d", awlen + 1, cmd_len + 1);

  a_slice_range :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) at_head && awvalid && !cmd_taken |-> 32'(burst_offset) + 32'(awlen) < 32'(region_beats))
  else
    $error("%m: burst at beat %h of %0d beats leaves slice %0d", burst_start, awlen + 1, cmd_slice);

endmodule
