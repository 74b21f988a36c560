// =============================================================================
// sch_mux_window.sv : line window that assembles one segment's beats
// =============================================================================

module sch_mux_window
  import sch_pkg::*;
  import sch_mux_pkg::*;
#(
    parameter int LINES = 8
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         open,
    input  logic [                  SlotW-1:0]                           open_slot,
    input  logic [               SubCount-1:0][PortWords-1:0]            port_write,
    input  logic [               SubCount-1:0][PortWords-1:0][SlotW-1:0] port_slot,
    input  logic [               SubCount-1:0][PortWords-1:0][WordW-1:0] port_word,
    output logic [               SubCount-1:0][PortWords-1:0]            port_below,
    output logic [               SubCount-1:0][PortWords-1:0]            port_above,
    input  logic                                                         zero_mark,
    input  logic [$clog2(LINES)+LineSlotW-1:0]                           zero_index,
    input  logic                                                         advance,
    output logic [               MemDataW-1:0]                           head_data,
    output logic [               MemStrbW-1:0]                           head_strb,
    output logic [               BeatOffW-1:0]                           head_beat,
    output logic [              LinePartW-1:0]                           head_part,
    output logic                                                         run_full,
    output logic                                                         top_valid,
    output logic [                  SlotW-1:0]                           top_slot
);

  localparam int WindowSlots = LINES * SlotsPerLine;
  localparam int IndexW = $clog2(LINES);
  localparam int RunLines = (BurstBeats + 2 * BeatsPerLine - 2) / BeatsPerLine;
  localparam int RunBeats = RunLines * BeatsPerLine;
  localparam int LineBits = SlotsPerLine * WordW;
  localparam int LineBytes = LineBits / 8;

  if (LINES < 8 || 2 ** IndexW != LINES) begin : g_bad_lines
    $error("sch_mux_window: LINES must be a power of two of at least 8");
  end

  logic [LineW-1:0] base_line;
  logic [WindowSlots-1:0] filled;
  logic [WordW-1:0] store[WindowSlots];

  // ===========================================================================
  // Head
  // ===========================================================================

  logic [LineW-1:0] next_line;
  logic [LinePartW-1:0] next_part;
  logic line_done;

  assign line_done = advance && head_part == LinePartW'(BeatsPerLine - 1);
  assign next_line = line_done ? base_line + 1'b1 : base_line;
  assign next_part = !advance ? head_part : (line_done ? '0 : head_part + 1'b1);
  assign head_beat = line_beat(base_line) + BeatOffW'(head_part);

  // ===========================================================================
  // Port placement
  // ===========================================================================

  // A word whose first beat is gone, or leaves in this cycle, is placed by a
  // short burst instead. The far edge uses the current base line, so a port
  // never writes the line that is being cleared.
  always_comb begin
    for (int p = 0; p < SubCount; p++) begin
      for (int w = 0; w < PortWords; w++) begin
        logic [LineW-1:0] line;
        logic [LinePartW-1:0] part;
        logic [LineW-1:0] ahead;
        line = slot_line(port_slot[p][w]);
        part = slot_first_part(port_slot[p][w][LineSlotW-1:0]);
        ahead = line - base_line;
        port_below[p][w] = line < next_line || (line == next_line && part < next_part);
        port_above[p][w] = !port_below[p][w] && ahead >= LineW'(LINES);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < SubCount; p++) begin
      for (int w = 0; w < PortWords; w++) begin
        if (port_write[p][w]) begin
          store[port_slot[p][w][IndexW+LineSlotW-1:0]] <= port_word[p][w];
        end
      end
    end
    if (zero_mark) begin
      for (int j = 0; j < SlotsPerLine; j++) begin
        if (LineSlotW'(j) >= zero_index[LineSlotW-1:0]) begin
          store[{zero_index[LineSlotW+IndexW-1:LineSlotW], LineSlotW'(j)}] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled    <= '0;
      base_line <= '0;
      head_part <= '0;
    end else if (open) begin
      filled    <= '0;
      base_line <= slot_line(open_slot);
      head_part <= slot_first_part(open_slot[LineSlotW-1:0]);
    end else begin
      for (int p = 0; p < SubCount; p++) begin
        for (int w = 0; w < PortWords; w++) begin
          if (port_write[p][w]) begin
            filled[port_slot[p][w][IndexW+LineSlotW-1:0]] <= 1'b1;
          end
        end
      end
      if (zero_mark) begin
        for (int j = 0; j < SlotsPerLine; j++) begin
          if (LineSlotW'(j) >= zero_index[LineSlotW-1:0]) begin
            filled[{zero_index[LineSlotW+IndexW-1:LineSlotW], LineSlotW'(j)}] <= 1'b1;
          end
        end
      end
      if (line_done) begin
        filled[{base_line[IndexW-1:0], LineSlotW'(0)}+:SlotsPerLine] <= '0;
      end
      base_line <= next_line;
      head_part <= next_part;
    end
  end

  // ===========================================================================
  // Highest slot placed
  // ===========================================================================

  logic [SlotW-1:0] highest;
  logic [SubCount-1:0][SlotW-1:0] port_top;

  // A port writes its second word only with its first, at a higher slot, so
  // only one candidate per port enters the comparison chain.
  always_comb begin
    for (int p = 0; p < SubCount; p++) begin
      port_top[p] = port_slot[p][0];
      for (int w = 1; w < PortWords; w++) begin
        if (port_write[p][w]) begin
          port_top[p] = port_slot[p][w];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || open) begin
      top_valid <= 1'b0;
      top_slot  <= '0;
    end else begin
      top_valid <= top_valid || |port_write;
      top_slot  <= highest;
    end
  end

  always_comb begin
    logic seen;
    seen    = top_valid;
    highest = top_slot;
    for (int p = 0; p < SubCount; p++) begin
      if (port_write[p][0] && (!seen || port_top[p] > highest)) begin
        seen    = 1'b1;
        highest = port_top[p];
      end
    end
  end

  // ===========================================================================
  // Ready beats from the head
  // ===========================================================================

  logic [LINES-1:0][BeatsPerLine-1:0] line_ready;
  logic [RunBeats-1:0] ordered_ready;

  always_comb begin
    for (int m = 0; m < LINES; m++) begin
      line_ready[m][0] = &filled[m*SlotsPerLine+:3];
      line_ready[m][1] = &filled[m*SlotsPerLine+2+:4];
      line_ready[m][2] = &filled[m*SlotsPerLine+5+:3];
    end
    for (int r = 0; r < RunLines; r++) begin
      ordered_ready[r*BeatsPerLine+:BeatsPerLine] = line_ready[IndexW'(base_line[IndexW-1:0]+IndexW'(r))];
    end
  end

  always_comb begin
    case (head_part)
      2'd0: run_full = &ordered_ready[0+:BurstBeats];
      2'd1: run_full = &ordered_ready[1+:BurstBeats];
      default: run_full = &ordered_ready[2+:BurstBeats];
    endcase
  end

  // ===========================================================================
  // Head beat
  // ===========================================================================

  logic [ LineBits-1:0] line_data;
  logic [LineBytes-1:0] line_strb;

  always_comb begin
    logic [IndexW+LineSlotW-1:0] line_slot;
    for (int j = 0; j < SlotsPerLine; j++) begin
      // unwritten slots send zeros under low strobes
      line_slot = {base_line[IndexW-1:0], LineSlotW'(j)};
      line_data[j*WordW+:WordW] = filled[line_slot] ? store[line_slot] : '0;
      line_strb[j*(WordW/8)+:WordW/8] = {(WordW / 8) {filled[line_slot]}};
    end
    case (head_part)
      2'd0: begin
        head_data = line_data[0+:MemDataW];
        head_strb = line_strb[0+:MemStrbW];
      end
      2'd1: begin
        head_data = line_data[MemDataW+:MemDataW];
        head_strb = line_strb[MemStrbW+:MemStrbW];
      end
      default: begin
        head_data = line_data[2*MemDataW+:MemDataW];
        head_strb = line_strb[2*MemStrbW+:MemStrbW];
      end
    endcase
  end

endmodule
