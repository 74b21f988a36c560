// =============================================================================
// sch_mux_comb_chk.sv : write combiner sequencing checker
// =============================================================================

module sch_mux_comb_chk
  import sch_pkg::*;
  import sch_mux_pkg::*;
#(
    parameter int ROWS_IN_FLIGHT = 2,
    parameter int RESERVE        = 2
) (
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic               [ BeatOffW-1:0]                             slice_beats,
    input logic               [          1:0]                             mode_current,
    input logic               [          1:0]                             mode_other,
    input logic                                                           current,
    input logic                                                           flush_bank,
    input logic               [ SubCount-1:0]                             done,
    input logic               [ SubCount-1:0][QueueCountW-1:0]            item_taken,
    input logic               [ SubCount-1:0][  PortWords-1:0]            port_place,
    input logic               [ SubCount-1:0][  PortWords-1:0][SlotW-1:0] port_slot,
    input logic                                                           seg_valid,
    input logic                                                           seg_last,
    input logic                                                           short_valid,
    input logic                                                           zero_push_valid,
    input sch_mux_zero_kind_e                                             zero_kind,
    input logic               [ BeatOffW-1:0]                             zero_beat,
    input logic                                                           cmd_push,
    input sch_wr_cmd_e                                                    cmd_kind,
    input logic               [ BeatOffW-1:0]                             cmd_beat,
    input logic               [BurstLenW-1:0]                             cmd_len,
    input logic                                                           beat_push,
    input logic                                                           beat_last,
    input int unsigned                                                    rows_open,
    input logic                                                           row_mark_sent,
    input logic               [  WrSlotW-1:0]                             slot_limit
);

  // bank modes, in the order of the combiner's enum
  localparam logic [1:0] Idle = 2'd0;
  localparam logic [1:0] Run = 2'd1;

  // ===========================================================================
  // Segment sequence
  // ===========================================================================

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) seg_valid && mode_current == Idle |-> !seg_last)
  else $error("%m: segment end waits while no segment runs");

  a_end_when_running :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) seg_valid && mode_current == Run |-> seg_last)
  else $error("%m: segment start arrives while a segment runs");

  a_one_closing :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) mode_current == Idle || mode_current == Run)
  else $error("%m: the bank that takes words is still closing");

  a_closing_bank :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) mode_other != Idle && mode_other != Run |-> flush_bank != current)
  else $error("%m: closing bank is not the one being flushed");

  for (genvar p = 0; p < SubCount; p++) begin : g_port
    a_done_holds :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) done[p] |-> item_taken[p] == '0)
    else $error("%m: port %0d takes words after its segment end", p);

    // The window keeps one top candidate per port on this order.
    a_second_above :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) port_place[p][1] |-> port_place[p][0] && port_slot[p][1] > port_slot[p][0])
    else $error("%m: port %0d places a second word not above its first", p);
  end

  // ===========================================================================
  // Bursts
  // ===========================================================================

  int unsigned owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= 0;
    end else if (cmd_push && cmd_kind == WrData) begin
      owed <= 32'(cmd_len) + 1;
    end else if (beat_push) begin
      owed <= owed - 1;
    end
  end

  a_burst_after_burst :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_push && cmd_kind == WrData |-> owed == 0 && !beat_push)
  else $error("%m: data command before the last burst's beats");

  a_beat_owed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) beat_push |-> owed != 0)
  else $error("%m: beat with no data command");

  a_last_beat :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) beat_push |-> beat_last == (owed == 1))
  else $error("%m: last flag wrong with %0d beats owed", owed);

  a_cmd_in_region :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_push && (cmd_kind == WrData || cmd_kind == WrZero) |-> 32'(cmd_beat) + 32'(cmd_len) + 1 <=
      32'(slice_beats))
  else $error("%m: burst runs past the slice region");

  a_zero_entry :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) zero_push_valid && zero_kind == ZeroFill |-> zero_beat < slice_beats)
  else $error("%m: zero fill starts past the region end");

  // ===========================================================================
  // Open slice rows
  // ===========================================================================

  a_rows_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) rows_open <= ROWS_IN_FLIGHT)
  else $error("%m: %0d slice rows open", rows_open);

  a_row_mark_open :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) row_mark_sent |-> rows_open != 0)
  else $error("%m: row mark with no slice row open");

  a_row_end_last :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) zero_push_valid && zero_kind == ZeroRowEnd |-> !short_valid)
  else $error("%m: row end queued before a short burst");

  // ===========================================================================
  // Write slots
  // ===========================================================================

  // The agent has eight write slots, and each write command is charged two
  // until they come back. At most six commands wait unissued (two in the
  // mux's command queue, two in the agent's command FIFO and one in each
  // address stage), so at most twenty slots are charged.
  localparam int Slots = 8;
  localparam int MostCharged = 20;

  logic        [WrSlotW-1:0] charged;
  logic signed [WrSlotW-1:0] free;
  logic                      write_push;
  logic                      limit_valid;
  logic        [WrSlotW-1:0] limit_before;

  assign write_push = cmd_push && (cmd_kind == WrData || cmd_kind == WrZero);
  assign free = slot_limit - charged;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      charged     <= '0;
      limit_valid <= 1'b0;
    end else begin
      charged      <= charged + (write_push ? WrSlotW'(2) : '0);
      limit_valid  <= 1'b1;
      limit_before <= slot_limit;
    end
  end

  a_zero_room :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_push && cmd_kind == WrZero |-> free >= $signed(
      WrSlotW'(RESERVE + 2)
  ))
  else $error("%m: zero fill sent with %0d write slots free", free);

  a_slots_charged :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) free <= $signed(
      WrSlotW'(Slots)
  ) && free >= $signed(
      WrSlotW'(Slots - MostCharged)
  ))
  else $error("%m: %0d write slots free against the agent's limit", free);

  // A fill follows the one before once its beats can have left.
  logic       zero_seen;
  logic [4:0] zero_clocks;
  logic [4:0] zero_beats_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zero_seen <= 1'b0;
    end else if (cmd_push && cmd_kind == WrZero) begin
      zero_seen         <= 1'b1;
      zero_clocks       <= 5'd1;
      zero_beats_before <= 5'(cmd_len) + 5'd1;
    end else if (zero_clocks != 5'd31) begin
      zero_clocks <= zero_clocks + 5'd1;
    end
  end

  a_zero_spacing :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_push && cmd_kind == WrZero && zero_seen |-> zero_clocks >= zero_beats_before)
  else $error("%m: zero fill %0d clocks after one of %0d beats", zero_clocks, zero_beats_before);

  // Slots come back, at most a split refund and a response a clock.
  a_limit_rises :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) limit_valid |-> WrSlotW'(slot_limit - limit_before) <= WrSlotW'(2))
  else $error("%m: slot limit moved from %0d to %0d", limit_before, slot_limit);

endmodule
