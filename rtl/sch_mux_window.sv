// =============================================================================
// sch_mux_window.sv : line window that assembles one segment's beats
// =============================================================================

module sch_mux_window
  import sch_pkg::*;
  import sch_mux_pkg::*;
#(
    parameter int LINES = 10
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             open,
    input  logic [      SlotW-1:0]                           open_slot,
    input  logic [   SubCount-1:0][PortWords-1:0]            port_write,
    input  logic [   SubCount-1:0][PortWords-1:0][SlotW-1:0] port_slot,
    input  logic [   SubCount-1:0][PortWords-1:0][WordW-1:0] port_word,
    output logic [   SubCount-1:0][PortWords-1:0]            port_below,
    output logic [   SubCount-1:0][PortWords-1:0]            port_above,
    input  logic                                             zero_mark,
    input  logic [      SlotW-1:0]                           zero_slot,
    input  logic                                             advance,
    output logic [   MemDataW-1:0]                           head_data,
    output logic [   MemStrbW-1:0]                           head_strb,
    output logic [   BeatOffW-1:0]                           head_beat,
    output logic                                             run_full,
    output logic [BurstCountW-1:0]                           run_beats,
    output logic                                             top_valid,
    output logic [      SlotW-1:0]                           top_slot
);

  localparam int WindowSlots = LINES * SlotsPerLine;
  localparam int IndexW = $clog2(LINES);
  localparam int SlotIndexW = $clog2(WindowSlots);
  localparam int RunLines = (BurstBeats + 2 * BeatsPerLine - 2) / BeatsPerLine;
  localparam int RunBeats = RunLines * BeatsPerLine;
  localparam int LineBits = SlotsPerLine * WordW;
  localparam int LineBytes = LineBits / 8;

  // Larger stores belong behind sch_ram_sp, whose single port could not take
  // the writes of four ports a clock.
  if (LINES < 8 || WindowSlots * WordW > 4096) begin : g_bad_lines
    $error("sch_mux_window: LINES must be at least 8 and the store at most 4096 bits");
  end

  logic [LineW-1:0] base_line;
  logic [LinePartW-1:0] head_part;
  logic [IndexW-1:0] base_index;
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
  // Ring position
  // ===========================================================================

  // Lines sit in a ring of LINES entries, and the base line is at base_index.
  // A line ahead of the base by less than LINES has a place in the ring.
  function automatic logic [IndexW-1:0] ring_line(logic [IndexW-1:0] base, logic [IndexW:0] offset);
    logic [IndexW:0] sum;
    sum = {1'b0, base} + offset;
    return (sum >= (IndexW + 1)'(LINES)) ? IndexW'(sum - (IndexW + 1)'(LINES)) : IndexW'(sum);
  endfunction

  function automatic logic [SlotIndexW-1:0] ring_slot(logic [IndexW-1:0] line,
                                                      logic [LineSlotW-1:0] j);
    return SlotIndexW'(line) * SlotIndexW'(SlotsPerLine) + SlotIndexW'(j);
  endfunction

  logic [SlotIndexW-1:0] head_slot;
  logic [SlotIndexW-1:0] zero_base;
  logic [IndexW:0] zero_ahead;

  assign head_slot  = ring_slot(base_index, '0);
  assign zero_ahead = (IndexW + 1)'(slot_line(zero_slot) - base_line);
  assign zero_base  = ring_slot(ring_line(base_index, zero_ahead), '0);

  // ===========================================================================
  // Port placement
  // ===========================================================================

  // A word whose first beat is gone, or leaves in this cycle, is placed by a
  // short burst instead. The far edge uses the current base line, so a port
  // never writes the line that is being cleared.
  logic [SubCount-1:0][PortWords-1:0][SlotIndexW-1:0] port_index;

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
        port_index[p][w] =
            ring_slot(ring_line(base_index, ahead[IndexW:0]), port_slot[p][w][LineSlotW-1:0]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < SubCount; p++) begin
      for (int w = 0; w < PortWords; w++) begin
        if (port_write[p][w]) begin
          store[port_index[p][w]] <= port_word[p][w];
        end
      end
    end
    if (zero_mark) begin
      for (int j = 0; j < SlotsPerLine; j++) begin
        if (LineSlotW'(j) >= zero_slot[LineSlotW-1:0]) begin
          store[zero_base+SlotIndexW'(j)] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled     <= '0;
      base_line  <= '0;
      base_index <= '0;
      head_part  <= '0;
    end else if (open) begin
      filled     <= '0;
      base_line  <= slot_line(open_slot);
      base_index <= '0;
      head_part  <= slot_first_part(open_slot[LineSlotW-1:0]);
    end else begin
      for (int p = 0; p < SubCount; p++) begin
        for (int w = 0; w < PortWords; w++) begin
          if (port_write[p][w]) begin
            filled[port_index[p][w]] <= 1'b1;
          end
        end
      end
      if (zero_mark) begin
        for (int j = 0; j < SlotsPerLine; j++) begin
          if (LineSlotW'(j) >= zero_slot[LineSlotW-1:0]) begin
            filled[zero_base+SlotIndexW'(j)] <= 1'b1;
          end
        end
      end
      if (line_done) begin
        filled[head_slot+:SlotsPerLine] <= '0;
        base_index <= ring_line(base_index, (IndexW + 1)'(1));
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

  // Ring reads select by comparison, so that no index can leave the ring.
  function automatic logic [SlotsPerLine-1:0] line_filled(logic [WindowSlots-1:0] flags,
                                                          logic [IndexW-1:0] line);
    line_filled = '0;
    for (int m = 0; m < LINES; m++) begin
      if (line == IndexW'(m)) begin
        line_filled = flags[m*SlotsPerLine+:SlotsPerLine];
      end
    end
  endfunction

  logic [RunLines-1:0][SlotsPerLine-1:0] run_filled;
  logic [RunBeats-1:0] ordered_ready;

  always_comb begin
    for (int r = 0; r < RunLines; r++) begin
      run_filled[r] = line_filled(filled, ring_line(base_index, (IndexW + 1)'(r)));
      ordered_ready[r*BeatsPerLine+0] = &run_filled[r][0+:3];
      ordered_ready[r*BeatsPerLine+1] = &run_filled[r][2+:4];
      ordered_ready[r*BeatsPerLine+2] = &run_filled[r][5+:3];
    end
  end

  // A nearly full window sends a full burst past a single unfilled slot, and
  // that word follows as a short burst. The slot is almost always a header
  // word far behind Co, and waiting for it would idle the channel while the
  // ports stall at the far edge.
  localparam int FarLines = LINES - 1;

  logic                ready_run;
  logic [RunLines-1:0] line_hole;
  logic [RunLines-1:0] line_holes;
  logic                one_hole;
  logic [   LineW-1:0] top_line;
  logic                far;

  always_comb begin
    for (int r = 0; r < RunLines; r++) begin
      logic [SlotsPerLine-1:0] hole;
      hole = ~run_filled[r];
      line_hole[r] = |hole;
      line_holes[r] = (hole & (hole - 1'b1)) != '0;
    end
    one_hole = line_holes == '0 && (line_hole & (line_hole - 1'b1)) == '0;
    top_line = slot_line(top_slot);
    far = top_valid && top_line >= base_line && top_line - base_line >= LineW'(FarLines);
  end

  always_comb begin
    case (head_part)
      2'd0: ready_run = &ordered_ready[0+:BurstBeats];
      2'd1: ready_run = &ordered_ready[1+:BurstBeats];
      default: ready_run = &ordered_ready[2+:BurstBeats];
    endcase
    run_full = ready_run || (far && one_hole);
  end

  // An early burst sends the rest of the head line whatever it holds, and
  // takes the ready beats behind it along up to a full burst. A late header
  // word then sends the lines before it in one burst instead of one burst a
  // line, which would cost the channel a command clock per line.
  localparam int TailBeats = RunBeats - BeatsPerLine;

  logic [BurstCountW-1:0] tail_ready;
  logic [BurstCountW-1:0] run_reach;

  always_comb begin
    logic stop;
    stop = 1'b0;
    tail_ready = '0;
    for (int k = 0; k < TailBeats; k++) begin
      stop = stop || !ordered_ready[BeatsPerLine+k];
      if (!stop) begin
        tail_ready = BurstCountW'(k + 1);
      end
    end
    run_reach = BurstCountW'(BeatsPerLine) - BurstCountW'(head_part) + tail_ready;
    run_beats = (run_full || run_reach > BurstCountW'(BurstBeats)) ? BurstCountW'(BurstBeats) :
        run_reach;
  end

  // ===========================================================================
  // Head beat
  // ===========================================================================

  logic [ LineBits-1:0] line_data;
  logic [LineBytes-1:0] line_strb;

  // unwritten slots send zeros under low strobes
  always_comb begin
    line_data = '0;
    line_strb = '0;
    for (int m = 0; m < LINES; m++) begin
      if (base_index == IndexW'(m)) begin
        for (int j = 0; j < SlotsPerLine; j++) begin
          if (filled[m*SlotsPerLine+j]) begin
            line_data[j*WordW+:WordW] = store[m*SlotsPerLine+j];
            line_strb[j*(WordW/8)+:WordW/8] = '1;
          end
        end
      end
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
