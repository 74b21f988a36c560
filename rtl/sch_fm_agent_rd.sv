// =============================================================================
// sch_fm_agent_rd.sv : frame memory read path of the agent
// =============================================================================

module sch_fm_agent_rd
  import sch_pkg::*;
#(
    parameter int SEQ_W       = 8,
    parameter int OUTSTANDING = 8
) (
    input  logic                             clk,
    input  logic                             rst_n,
           sch_rd_if.dst                     rd,
           sch_axi_if.master                 axi,
    input  logic             [         27:0] base_beats,
    input  logic             [ BeatOffW-1:0] slice_beats,
    // command head for the interlock
    output logic                             head_valid,
    output logic                             head_data,
    output logic             [SliceRowW-1:0] head_row,
    input  logic                             head_hold,
    output logic                             head_taken,
    // row end markers
    output logic                             row_end_valid,
    output logic             [SliceRowW-1:0] row_end_row,
    output logic             [    SEQ_W-1:0] row_end_seq,
    output logic             [    SEQ_W-1:0] done_count,
    // events
    output logic                             rd_error
);

  localparam int CMD_W = $bits(
      sch_rd_cmd_e
  ) + SliceIdxW + SliceRowW + BeatOffW + BurstLenW + RdTagW;
  localparam int BURST_W = RdTagW + 1;
  localparam int BURST_DEPTH = OUTSTANDING;
  localparam int BEAT_W = MemDataW + RdTagW + 1;
  localparam int CMD_DEPTH = 2;
  localparam int BEAT_DEPTH = 2;

  // Levels and flags with no use here. The FIFO checkers watch the levels.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  $clog2(CMD_DEPTH+1)-1:0] cmd_count;
  logic [$clog2(BURST_DEPTH+1)-1:0] burst_count;
  logic [ $clog2(BEAT_DEPTH+1)-1:0] beat_count;
  logic                             burst_in_ready;
  logic                             burst_valid;
  logic                             mark_frame;
  logic                             load_single;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Command queue
  // ===========================================================================

  typedef struct packed {
    sch_rd_cmd_e          kind;
    logic [SliceIdxW-1:0] slice;
    logic [SliceRowW-1:0] row;
    logic [BeatOffW-1:0]  beat;
    logic [BurstLenW-1:0] len;
    logic [RdTagW-1:0]    tag;
  } command_t;

  command_t             cmd_in;
  command_t             head;
  logic                 head_ready;
  logic                 pass_ready;
  logic     [CMD_W-1:0] head_bits;

  assign cmd_in = '{
          kind: rd.cmd_type,
          slice: rd.cmd_slice,
          row: rd.cmd_row,
          beat: rd.cmd_beat,
          len: rd.cmd_len,
          tag: rd.cmd_tag
      };

  sch_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd.cmd_valid),
      .in_ready (rd.cmd_ready),
      .in_data  (cmd_in),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head_bits),
      .count    (cmd_count)
  );

  assign head = command_t'(head_bits);
  assign head_data = head.kind == RdData;
  assign head_row = head.row;
  assign head_ready = pass_ready && !head_hold;
  assign head_taken = head_valid && head_ready;

  // ===========================================================================
  // Address pipeline
  // ===========================================================================

  logic              mark_valid;
  logic [RdTagW-1:0] ar_tag;
  logic              ar_cmd_last;
  logic              r_done;

  sch_fm_agent_burst #(
      .SIDE_W     (RdTagW),
      .SEQ_W      (SEQ_W),
      .OUTSTANDING(OUTSTANDING)
  ) u_burst (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_valid    (head_valid && !head_hold),
      .cmd_ready    (pass_ready),
      .cmd_marker   (!head_data),
      .cmd_frame    (1'b0),
      .cmd_slice    (head.slice),
      .cmd_row      (head.row),
      .cmd_beat     (head.beat),
      .cmd_len      (head.len),
      .cmd_side     (head.tag),
      .base_beats   (base_beats),
      .slice_beats  (slice_beats),
      .addr_valid   (axi.arvalid),
      .addr_ready   (axi.arready),
      .addr         (axi.araddr),
      .addr_len     (axi.arlen),
      .addr_side    (ar_tag),
      .addr_cmd_last(ar_cmd_last),
      .load_single  (load_single),
      .burst_done   (r_done),
      .mark_valid   (mark_valid),
      .mark_ready   (1'b1),
      .mark_frame   (mark_frame),
      .mark_row     (row_end_row),
      .mark_seq     (row_end_seq),
      .done_count   (done_count)
  );

  assign axi.arid = 4'd1;
  assign axi.arsize = 3'd4;
  assign axi.arburst = 2'b01;
  assign row_end_valid = mark_valid;

  // ===========================================================================
  // Bursts awaiting their data
  // ===========================================================================

  logic [BURST_W-1:0] burst_bits;
  logic [ RdTagW-1:0] burst_tag;
  logic               burst_cmd_last;

  sch_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi.arvalid && axi.arready),
      .in_ready (burst_in_ready),
      .in_data  ({ar_cmd_last, ar_tag}),
      .out_valid(burst_valid),
      .out_ready(r_done),
      .out_data (burst_bits),
      .count    (burst_count)
  );

  assign {burst_cmd_last, burst_tag} = burst_bits;

  // ===========================================================================
  // Read data to the parser
  // ===========================================================================

  logic              r_beat;
  logic              beat_room;
  logic [BEAT_W-1:0] beat_bits;

  // Gated so that the channel is quiet in the clock that rst_n falls
  assign axi.rready = rst_n && beat_room;
  assign r_beat = axi.rvalid && axi.rready;
  assign r_done = r_beat && axi.rlast;

  sch_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_beat),
      .in_ready (beat_room),
      .in_data  ({axi.rlast && burst_cmd_last, burst_tag, axi.rdata}),
      .out_valid(rd.r_valid),
      .out_ready(rd.r_ready),
      .out_data (beat_bits),
      .count    (beat_count)
  );

  assign {rd.r_last, rd.r_tag, rd.r_data} = beat_bits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_error <= 1'b0;
    end else begin
      rd_error <= r_beat && axi.rresp[1];
    end
  end

endmodule
