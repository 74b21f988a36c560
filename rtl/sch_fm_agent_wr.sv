// =============================================================================
// sch_fm_agent_wr.sv : frame memory write path of the agent
// =============================================================================

module sch_fm_agent_wr
  import sch_pkg::*;
#(
    parameter int SEQ_W       = 8,
    parameter int OUTSTANDING = 8
) (
    input  logic                             clk,
    input  logic                             rst_n,
           sch_wr_if.dst                     wr,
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
    output logic                             frame_done,
    output logic                             wr_error
);

  localparam int CMD_W = $bits(sch_wr_cmd_e) + SliceIdxW + SliceRowW + BeatOffW + BurstLenW;
  localparam int DATA_W = MemDataW + MemStrbW;
  localparam int BURST_W = BurstLenW + 1;
  localparam int BURST_DEPTH = OUTSTANDING;
  localparam int CMD_DEPTH = 2;
  localparam int DATA_DEPTH = 2;

  // Levels and flags with no use here. The FIFO checkers watch the levels.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  $clog2(CMD_DEPTH+1)-1:0] cmd_count;
  logic [$clog2(BURST_DEPTH+1)-1:0] burst_count;
  logic [ $clog2(DATA_DEPTH+1)-1:0] data_count;
  logic                             burst_in_ready;
  logic                             aw_cmd_last;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Command queue
  // ===========================================================================

  typedef struct packed {
    sch_wr_cmd_e          kind;
    logic [SliceIdxW-1:0] slice;
    logic [SliceRowW-1:0] row;
    logic [BeatOffW-1:0]  beat;
    logic [BurstLenW-1:0] len;
  } command_t;

  command_t             cmd_in;
  command_t             head;
  logic                 head_ready;
  logic                 pass_ready;
  logic     [CMD_W-1:0] head_bits;

  assign cmd_in = '{
          kind: wr.cmd_type,
          slice: wr.cmd_slice,
          row: wr.cmd_row,
          beat: wr.cmd_beat,
          len: wr.cmd_len
      };

  sch_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr.cmd_valid),
      .in_ready (wr.cmd_ready),
      .in_data  (cmd_in),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head_bits),
      .count    (cmd_count)
  );

  assign head = command_t'(head_bits);
  assign head_data = head.kind == WrData || head.kind == WrZero;
  assign head_row = head.row;
  assign head_ready = pass_ready && !head_hold;
  assign head_taken = head_valid && head_ready;

  // ===========================================================================
  // Address pipeline
  // ===========================================================================

  logic                 frame_mark_valid;
  logic                 mark_valid;
  logic                 mark_ready;
  logic                 mark_frame;
  logic [SliceRowW-1:0] mark_row;
  logic [    SEQ_W-1:0] mark_seq;
  logic                 aw_zero;
  logic                 b_done;
  logic                 b_open;
  logic                 load_single;

  sch_fm_agent_burst #(
      .SIDE_W     (1),
      .SEQ_W      (SEQ_W),
      .OUTSTANDING(OUTSTANDING)
  ) u_burst (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_valid    (head_valid && !head_hold),
      .cmd_ready    (pass_ready),
      .cmd_marker   (!head_data),
      .cmd_frame    (head.kind == WrFrameEnd),
      .cmd_slice    (head.slice),
      .cmd_row      (head.row),
      .cmd_beat     (head.beat),
      .cmd_len      (head.len),
      .cmd_side     (head.kind == WrZero),
      .base_beats   (base_beats),
      .slice_beats  (slice_beats),
      .addr_valid   (axi.awvalid),
      .addr_ready   (axi.awready),
      .addr         (axi.awaddr),
      .addr_len     (axi.awlen),
      .addr_side    (aw_zero),
      .addr_cmd_last(aw_cmd_last),
      .load_single  (load_single),
      .burst_done   (b_done),
      .mark_valid   (mark_valid),
      .mark_ready   (mark_ready),
      .mark_frame   (mark_frame),
      .mark_row     (mark_row),
      .mark_seq     (mark_seq),
      .done_count   (done_count)
  );

  assign axi.awid = '0;
  assign axi.awsize = 3'd4;
  assign axi.awburst = 2'b01;

  // ===========================================================================
  // Row and frame ends
  // ===========================================================================

  // One frame end waits at a time. A second one, which the frame sequencing
  // never produces, would stall here until the first completes.
  logic             frame_pending;
  logic [SEQ_W-1:0] frame_seq;
  logic [SEQ_W-1:0] frame_gap;
  logic             frame_complete;

  assign mark_ready = !(mark_frame && frame_pending);
  assign frame_mark_valid = mark_valid && mark_ready && mark_frame;
  assign row_end_valid = mark_valid && mark_ready && !mark_frame;
  assign row_end_row = mark_row;
  assign row_end_seq = mark_seq;

  assign frame_gap = done_count - frame_seq;
  assign frame_complete = frame_pending && !frame_gap[SEQ_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_pending <= 1'b0;
      frame_done    <= 1'b0;
    end else begin
      frame_done <= frame_complete;
      if (frame_mark_valid) begin
        frame_pending <= 1'b1;
      end else if (frame_complete) begin
        frame_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frame_mark_valid) begin
      frame_seq <= mark_seq;
    end
  end

  // ===========================================================================
  // Accepted bursts awaiting their data
  // ===========================================================================

  logic                 burst_valid;
  logic                 burst_pop;
  logic [  BURST_W-1:0] burst_bits;
  logic [BurstLenW-1:0] burst_len;
  logic                 burst_zero;

  sch_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi.awvalid && axi.awready),
      .in_ready (burst_in_ready),
      .in_data  ({aw_zero, axi.awlen[BurstLenW-1:0]}),
      .out_valid(burst_valid),
      .out_ready(burst_pop),
      .out_data (burst_bits),
      .count    (burst_count)
  );

  assign {burst_zero, burst_len} = burst_bits;

  // ===========================================================================
  // Write data
  // ===========================================================================

  logic                 data_valid;
  logic                 data_pop;
  logic [   DATA_W-1:0] data_bits;
  logic [BurstLenW-1:0] beat_count;
  logic                 w_held;
  logic                 w_free;
  logic                 w_load;
  logic                 w_last_beat;

  sch_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr.w_valid),
      .in_ready (wr.w_ready),
      .in_data  ({wr.w_strb, wr.w_data}),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data (data_bits),
      .count    (data_count)
  );

  // Both are gated so that the channels are quiet in the clock that rst_n
  // falls, before the flops clear.
  assign axi.wvalid = rst_n && w_held;
  assign axi.bready = rst_n && b_open;

  assign w_free = !axi.wvalid || axi.wready;
  assign w_load = w_free && burst_valid && (burst_zero || data_valid);
  assign w_last_beat = beat_count == burst_len;
  assign data_pop = w_load && !burst_zero;
  assign burst_pop = w_load && w_last_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_held     <= 1'b0;
      beat_count <= '0;
    end else begin
      if (w_free) begin
        w_held <= w_load;
      end
      if (w_load) begin
        beat_count <= w_last_beat ? '0 : beat_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      axi.wlast <= w_last_beat;
      if (burst_zero) begin
        axi.wdata <= '0;
        axi.wstrb <= '1;
      end else begin
        {axi.wstrb, axi.wdata} <= data_bits;
      end
    end
  end

  // ===========================================================================
  // Write slot credits
  // ===========================================================================

  // A command that leaves as one burst gives back the slot held for its
  // split, and every write response gives back one more.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr.slot_limit <= WrSlotW'(OUTSTANDING);
    end else begin
      wr.slot_limit <= wr.slot_limit + WrSlotW'(load_single) + WrSlotW'(b_done);
    end
  end

  // ===========================================================================
  // Write responses
  // ===========================================================================

  assign b_done = axi.bvalid && axi.bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_open   <= 1'b0;
      wr_error <= 1'b0;
    end else begin
      b_open   <= 1'b1;
      wr_error <= b_done && axi.bresp[1];
    end
  end

endmodule
