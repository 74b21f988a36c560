// =============================================================================
// sch_wr_if.sv : slice write requests from the mux to the memory agent
// =============================================================================

interface sch_wr_if
  import sch_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // Commands, in issue order:
  //   WrData     len+1 beats at beat offset "beat" of slice "slice", data on w_*
  //   WrZero     len+1 beats of zeros with every strobe set, no data on w_*
  //   WrRowEnd   every write of slice row "row" has been issued
  //   WrFrameEnd every write of the frame has been issued
  // A burst never runs past the end of its slice region. It may cross a
  // 4 KB boundary, which the agent splits.
  logic                        cmd_valid;
  logic                        cmd_ready;
  sch_wr_cmd_e                 cmd_type;
  logic        [SliceIdxW-1:0] cmd_slice;
  logic        [SliceRowW-1:0] cmd_row;
  logic        [ BeatOffW-1:0] cmd_beat;
  logic        [BurstLenW-1:0] cmd_len;

  // Data beats of WrData commands, in command order
  logic                        w_valid;
  logic                        w_ready;
  logic        [ MemDataW-1:0] w_data;
  logic        [ MemStrbW-1:0] w_strb;
  logic                        w_last;

  // Write slot credit limit, a running count from the agent. It starts at the
  // agent's outstanding limit and rises by every slot that comes free. The
  // source charges two slots for each WrData or WrZero command it queues,
  // because the agent may split it at a 4 KB boundary, and the agent gives
  // the second back when the command leaves as a single burst. A WrZero goes
  // only while two slots are free for it, so it never waits for a slot.
  logic        [  WrSlotW-1:0] slot_limit;

  modport src(
      output cmd_valid,
      input cmd_ready,
      output cmd_type,
      output cmd_slice,
      output cmd_row,
      output cmd_beat,
      output cmd_len,
      output w_valid,
      input w_ready,
      output w_data,
      output w_strb,
      output w_last,
      input slot_limit
  );
  modport dst(
      input cmd_valid,
      output cmd_ready,
      input cmd_type,
      input cmd_slice,
      input cmd_row,
      input cmd_beat,
      input cmd_len,
      input w_valid,
      output w_ready,
      input w_data,
      input w_strb,
      input w_last,
      output slot_limit
  );
  modport mon(
      input cmd_valid,
      input cmd_ready,
      input cmd_type,
      input cmd_slice,
      input cmd_row,
      input cmd_beat,
      input cmd_len,
      input w_valid,
      input w_ready,
      input w_data,
      input w_strb,
      input w_last,
      input slot_limit
  );

endinterface
