// =============================================================================
// sch_rd_if.sv : slice read requests from the parser to the memory agent
// =============================================================================

interface sch_rd_if
  import sch_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // Commands, in issue order:
  //   RdData   len+1 beats at beat offset "beat" of slice "slice" in slice row
  //            "row"; the data returns with "tag"
  //   RdRowEnd the parser has issued its last read of slice row "row"
  // Read data returns in command order. The agent holds a command while the
  // ordering rules of the interface datasheet (section 3.5) require it.
  logic                        cmd_valid;
  logic                        cmd_ready;
  sch_rd_cmd_e                 cmd_type;
  logic        [SliceIdxW-1:0] cmd_slice;
  logic        [SliceRowW-1:0] cmd_row;
  logic        [ BeatOffW-1:0] cmd_beat;
  logic        [BurstLenW-1:0] cmd_len;
  logic        [   RdTagW-1:0] cmd_tag;

  logic                        r_valid;
  logic                        r_ready;
  logic        [ MemDataW-1:0] r_data;
  logic                        r_last;
  logic        [   RdTagW-1:0] r_tag;

  modport src(
      output cmd_valid,
      input cmd_ready,
      output cmd_type,
      output cmd_slice,
      output cmd_row,
      output cmd_beat,
      output cmd_len,
      output cmd_tag,
      input r_valid,
      output r_ready,
      input r_data,
      input r_last,
      input r_tag
  );
  modport dst(
      input cmd_valid,
      output cmd_ready,
      input cmd_type,
      input cmd_slice,
      input cmd_row,
      input cmd_beat,
      input cmd_len,
      input cmd_tag,
      output r_valid,
      input r_ready,
      output r_data,
      output r_last,
      output r_tag
  );
  modport mon(
      input cmd_valid,
      input cmd_ready,
      input cmd_type,
      input cmd_slice,
      input cmd_row,
      input cmd_beat,
      input cmd_len,
      input cmd_tag,
      input r_valid,
      input r_ready,
      input r_data,
      input r_last,
      input r_tag
  );

endinterface
