// =============================================================================
// sch_dec_parse_fetch.sv : slice read requests and window refill
// =============================================================================

module sch_dec_parse_fetch
  import sch_pkg::*;
  import sch_dec_parse_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
           sch_rd_if.src                                  rd,
    // the frame set is shared, so each unit reads only part of it
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t                                        frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          frame_init,
    input  logic                                          frame_run,
    output logic                                          idle,
    output logic                                          write_valid,
    output logic                                          write_full,
    input  logic                                          write_take,
    output logic         [  SliceColW-1:0]                write_col,
    output logic         [BufferAddrW-1:0]                write_line,
    output logic         [      LineW-1:0]                write_data,
    input  logic         [            2:0][SliceColW-1:0] query_col,
    output logic         [            2:0][ LinePtrW-1:0] query_landed,
    input  logic         [  SliceColW-1:0]                base_col,
    input  logic         [  SliceRowW-1:0]                base_row,
    output logic                                          base_valid,
    output logic         [   LinePtrW-1:0]                base_line,
    input  logic                                          consumer_valid,
    input  logic         [  SliceColW-1:0]                consumer_col,
    input  logic         [   LinePtrW-1:0]                consumer_line,
    input  logic                                          slice_end,
    input  logic         [  SliceColW-1:0]                slice_end_col,
    input  logic         [  SliceRowW-1:0]                slice_end_row
);

  // one entry per column index, so no select can pass the end
  localparam int Cols = 2 ** SliceColW;
  localparam int BurstBeatsMax = 16;
  localparam int OutstandingW = 12;
  localparam int CmdFifoDepth = 2;
  localparam int AheadBeatsMax = 32;

  typedef struct packed {
    sch_rd_cmd_e          cmd_type;
    logic [SliceIdxW-1:0] slice;
    logic [SliceRowW-1:0] row;
    logic [BeatOffW-1:0]  beat;
    logic [BurstLenW-1:0] len;
    logic [RdTagW-1:0]    tag;
  } cmd_t;

  // ===========================================================================
  // Per-column state
  // ===========================================================================

  logic [        Cols-1:0][SliceRowW-1:0] read_row;
  logic [        Cols-1:0][ BeatOffW-1:0] read_beat;
  logic [        Cols-1:0]                read_done;
  logic [        Cols-1:0][ LinePtrW-1:0] alloc;
  logic [        Cols-1:0][ LinePtrW-1:0] landed;
  logic [        Cols-1:0][ LinePtrW-1:0] freed;
  logic [        Cols-1:0][ LinePtrW-1:0] next_base;
  logic [        Cols-1:0][SliceRowW-1:0] consumer_row;
  logic [        Cols-1:0][ LinePtrW-1:0] consumer_base;

  logic [   SliceRowW-1:0]                low_row;
  logic [   SliceIdxW-1:0]                low_slice;
  logic [             1:0][  SliceColW:0] finished;
  logic [   SliceColW-1:0]                visit;
  logic [        Cols-1:0]                urgent;
  logic                                   rows_ended;
  logic [OutstandingW-1:0]                outstanding;

  logic [    LinePtrW-1:0]                window_lines;
  logic [    LinePtrW-1:0]                burst_lines;

  assign window_lines = LinePtrW'(BufferLines) >> frame.window_shift;
  // a burst waits for a quarter window of room, then takes what fits
  assign burst_lines = (window_lines >> 2) < LinePtrW'(BurstBeatsMax / 2)
                     ? window_lines >> 2 : LinePtrW'(BurstBeatsMax / 2);
  assign rows_ended = low_row == frame.slice_rows;

  for (genvar q = 0; q < 3; q++) begin : g_query
    assign query_landed[q] = landed[query_col[q]];
  end

  // slice base for the parser's next context
  always_comb begin
    base_valid = 1'b0;
    base_line  = consumer_base[base_col];
    if (consumer_row[base_col] == base_row) begin
      base_valid = 1'b1;
    end else if (read_row[base_col] == base_row) begin
      base_valid = 1'b1;
      base_line  = next_base[base_col];
    end
  end

  // ===========================================================================
  // Request decision
  // ===========================================================================

  cmd_t                              cmd_in;
  cmd_t                              cmd_out;
  logic                              cmd_push;
  logic                              cmd_ready;
  logic                              cmd_valid;
  logic [$clog2(CmdFifoDepth+1)-1:0] cmd_count;

  logic                              row_end_due;
  logic                              advance;
  logic                              issue;
  logic [              BeatOffW-1:0] burst_beats;
  logic [              LinePtrW-1:0] burst_need;
  logic [              BeatOffW-1:0] room_beats;
  logic                              visit_last;

  assign row_end_due  = frame_run && !rows_ended && finished[low_row[0]] == (SliceColW + 1)'(frame.spr);

  // ===========================================================================
  // Visit order
  // ===========================================================================

  // A column is urgent while it holds less than a segment at the cost cap
  // (two lines a block) past its consumer and can take a burst or move to its
  // next slice row. Urgent columns are visited first, so that at a frame
  // start the channel serves the segments that the parser needs next rather
  // than lines of columns that are far ahead.
  logic [Cols-1:0] urgent_next;
  logic [SliceColW-1:0] urgent_first;

  always_comb begin
    for (int c = 0; c < Cols; c++) begin
      logic [LinePtrW-1:0] lead;
      logic [LinePtrW-1:0] segment_lines;
      logic                take_burst;
      logic                take_row;
      lead = alloc[c] - freed[c];
      segment_lines = LinePtrW'({
        c == 32'(frame.spr) - 1 ? frame.blocks_last : frame.blocks_full, 1'b0
      });
      take_burst = !read_done[c] && window_lines - lead >= burst_lines;
      take_row = read_done[c] && read_row[c] <= low_row && read_row[c] <= consumer_row[c]
               && read_row[c] + 1'b1 < frame.slice_rows;
      urgent_next[c] = c < 32'(frame.spr) && lead < segment_lines && (take_burst || take_row);
    end
  end

  // the first urgent column after the visited one, wrapping round
  always_comb begin
    logic [2*Cols-1:0] order;
    order = {urgent, urgent & ~((Cols'(2) << visit) - 1'b1)};
    urgent_first = '0;
    for (int i = 2 * Cols - 1; i >= 0; i--) begin
      if (order[i]) begin
        urgent_first = SliceColW'(i);
      end
    end
  end

  // The visited column's state is taken into registers a clock before its
  // request is decided. A column is never picked twice in a row, and a slice
  // end on the picked column in either clock cancels the request, so the
  // picked state is current where it matters. A freed count that moved on
  // meanwhile only understates the room.
  typedef struct packed {
    logic [SliceColW-1:0] col;
    logic [SliceRowW-1:0] read_row;
    logic [BeatOffW-1:0]  read_beat;
    logic                 read_done;
    logic [BeatOffW-1:0]  remaining;
    logic [LinePtrW-1:0]  space;
    logic [LinePtrW-1:0]  alloc;
    logic                 consumer_reached;
    logic                 has_next_row;
    logic                 urgent;
    logic                 clash;
  } pick_t;

  pick_t pick;
  logic  pick_valid;
  logic  clash;

  always_ff @(posedge clk) begin
    if (!rst_n || frame_init) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= frame_run && !(pick_valid && pick.col == visit);
    end
  end

  always_ff @(posedge clk) begin
    pick.col              <= visit;
    pick.read_row         <= read_row[visit];
    pick.read_beat        <= read_beat[visit];
    pick.read_done        <= read_done[visit];
    pick.remaining        <= frame.slice_beats - read_beat[visit];
    pick.space            <= window_lines - (alloc[visit] - freed[visit]);
    pick.alloc            <= alloc[visit];
    pick.consumer_reached <= read_row[visit] <= consumer_row[visit];
    pick.has_next_row     <= read_row[visit] + 1'b1 < frame.slice_rows;
    pick.urgent           <= urgent[visit];
    pick.clash            <= slice_end && slice_end_col == visit;
  end

  assign clash = pick.clash || (slice_end && slice_end_col == pick.col);
  assign room_beats = BeatOffW'({pick.space, 1'b0}) < BeatOffW'(BurstBeatsMax)
                    ? BeatOffW'({pick.space, 1'b0}) : BeatOffW'(BurstBeatsMax);
  assign burst_beats = pick.remaining < room_beats ? pick.remaining : room_beats;
  assign burst_need = LinePtrW'((burst_beats + 1'b1) >> 1);
  assign visit_last = burst_beats == pick.remaining;

  always_comb begin
    advance = 1'b0;
    issue   = 1'b0;
    if (frame_run && pick_valid && cmd_ready && !row_end_due && !clash) begin
      if (pick.read_done) begin
        // a column reads at most one slice ahead of its consumer, so one
        // saved base per column is enough
        advance = pick.read_row <= low_row && pick.consumer_reached && pick.has_next_row;
      end else begin
        // Memory answers in order, so bursts of columns that are not urgent
        // stop at two in flight to keep an urgent column from waiting
        // behind every read slot of the agent.
        issue = pick.remaining != '0 && (pick.space >= burst_lines || visit_last)
              && (pick.urgent || outstanding < OutstandingW'(AheadBeatsMax));
      end
    end
  end

  always_comb begin
    cmd_in = '0;
    if (row_end_due) begin
      cmd_in.cmd_type = RdRowEnd;
      cmd_in.row      = low_row;
    end else begin
      cmd_in.cmd_type = RdData;
      cmd_in.slice    = (pick.read_row == low_row ? low_slice : low_slice + SliceIdxW'(frame.spr))
                      + SliceIdxW'(pick.col);
      cmd_in.row = pick.read_row;
      cmd_in.beat = pick.read_beat;
      cmd_in.len = BurstLenW'(burst_beats - 1'b1);
      cmd_in.tag = RdTagW'(pick.col);
    end
  end

  assign cmd_push = (row_end_due && cmd_ready) || issue;

  sch_fifo #(
      .WIDTH($bits(cmd_t)),
      .DEPTH(CmdFifoDepth)
  ) u_cmd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_push),
      .in_ready (cmd_ready),
      .in_data  (cmd_in),
      .out_valid(cmd_valid),
      .out_ready(rd.cmd_ready),
      .out_data (cmd_out),
      .count    (cmd_count)
  );

  assign rd.cmd_valid = cmd_valid;
  assign rd.cmd_type  = cmd_out.cmd_type;
  assign rd.cmd_slice = cmd_out.slice;
  assign rd.cmd_row   = cmd_out.row;
  assign rd.cmd_beat  = cmd_out.beat;
  assign rd.cmd_len   = cmd_out.len;
  assign rd.cmd_tag   = cmd_out.tag;

  // ===========================================================================
  // Read data into lines
  // ===========================================================================

  // Hold up to three lines so that lookahead reads can go first. A landing
  // line waits while a read takes its bank, so the beats stop while the held
  // lines and the lines in flight could fill the hold. The write of this
  // clock is left out of the count, because its grant depends on the step.
  localparam int HoldLines = 3;

  logic                 second_half;
  logic                 line_done;
  logic [    LineW-1:0] line_data;
  logic [SliceColW-1:0] line_col;
  logic                 beat_take;
  logic                 line_end;
  logic [          1:0] held_count;
  logic [          2:0] lines_due;

  assign beat_take = rd.r_valid && rd.r_ready;
  assign line_end  = beat_take && (second_half || rd.r_last);
  assign lines_due = 3'(held_count) + 3'(line_done) + 3'(line_end);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd.r_ready  <= 1'b0;
      second_half <= 1'b0;
      line_done   <= 1'b0;
    end else begin
      rd.r_ready <= lines_due < 3'(HoldLines);
      line_done  <= line_end;
      if (beat_take) begin
        second_half <= !second_half && !rd.r_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      if (second_half) begin
        line_data <= {rd.r_data, line_data[MemDataW-1:0]};
      end else begin
        line_data <= {{MemDataW{1'b0}}, rd.r_data};
      end
      line_col <= SliceColW'(rd.r_tag);
    end
  end

  localparam int HoldSlotW = $clog2(HoldLines);

  logic [HoldLines-1:0][    LineW-1:0] held_data;
  logic [HoldLines-1:0][SliceColW-1:0] held_col;
  logic                                held_push;
  logic                                held_pop;
  logic [HoldSlotW-1:0]                held_slot;

  assign held_pop  = write_take && held_count != '0;
  assign held_push = line_done && (held_count != '0 || !write_take);
  assign held_slot = HoldSlotW'(held_count - 2'(held_pop));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
    end else begin
      held_count <= held_count + 2'(held_push) - 2'(held_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (held_pop) begin
      for (int h = 0; h < HoldLines - 1; h++) begin
        held_data[h] <= held_data[h+1];
        held_col[h]  <= held_col[h+1];
      end
    end
    if (held_push) begin
      held_data[held_slot] <= line_data;
      held_col[held_slot]  <= line_col;
    end
  end

  assign write_valid = held_count != '0 || line_done;
  assign write_full  = held_count >= 2'(HoldLines - 1);
  assign write_col   = held_count != '0 ? held_col[0] : line_col;
  assign write_line  = landed[write_col][BufferAddrW-1:0];
  assign write_data  = held_count != '0 ? held_data[0] : line_data;

  // ===========================================================================
  // Column state update
  // ===========================================================================

  logic [SliceColW-1:0] visit_next;

  assign visit_next = (visit + 1'b1 >= frame.spr) ? '0 : visit + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || frame_init) begin
      read_row      <= '0;
      read_beat     <= '0;
      read_done     <= '0;
      alloc         <= '0;
      landed        <= '0;
      freed         <= '0;
      next_base     <= '0;
      consumer_row  <= '0;
      consumer_base <= '0;
      low_row       <= '0;
      low_slice     <= '0;
      finished      <= '0;
      visit         <= '0;
      urgent        <= '0;
      outstanding   <= '0;
    end else begin
      logic [1:0][SliceColW:0] finished_next;
      finished_next = finished;

      if (frame_run) begin
        visit <= |urgent ? urgent_first : visit_next;
      end
      urgent <= urgent_next;

      // row end
      if (row_end_due && cmd_ready) begin
        low_row   <= low_row + 1'b1;
        low_slice <= low_slice + SliceIdxW'(frame.spr);
        finished_next[low_row[0]] = '0;
      end

      // picked column
      if (advance) begin
        read_row[pick.col]  <= pick.read_row + 1'b1;
        read_done[pick.col] <= 1'b0;
        read_beat[pick.col] <= '0;
        next_base[pick.col] <= pick.alloc;
      end
      if (issue) begin
        alloc[pick.col]     <= pick.alloc + burst_need;
        read_beat[pick.col] <= pick.read_beat + burst_beats;
        if (visit_last) begin
          read_done[pick.col] <= 1'b1;
          finished_next[pick.read_row[0]] = finished_next[pick.read_row[0]] + 1'b1;
        end
      end

      // consumer position
      if (consumer_valid) begin
        freed[consumer_col] <= consumer_line;
      end

      // slice end, which drops the unread rest of the slice
      if (slice_end) begin
        consumer_row[slice_end_col] <= slice_end_row + 1'b1;
        if (read_row[slice_end_col] == slice_end_row) begin
          consumer_base[slice_end_col] <= alloc[slice_end_col];
          freed[slice_end_col]         <= alloc[slice_end_col];
          if (!read_done[slice_end_col]) begin
            read_done[slice_end_col] <= 1'b1;
            finished_next[slice_end_row[0]] = finished_next[slice_end_row[0]] + 1'b1;
          end
        end else begin
          consumer_base[slice_end_col] <= next_base[slice_end_col];
          freed[slice_end_col]         <= next_base[slice_end_col];
        end
      end

      finished <= finished_next;

      // landed lines
      if (write_take) begin
        landed[write_col] <= landed[write_col] + 1'b1;
      end

      outstanding <= outstanding
          + ((issue) ? OutstandingW'(burst_beats) : '0)
          - OutstandingW'(beat_take);
    end
  end

  assign idle = rows_ended && !cmd_valid && outstanding == '0 && !line_done && held_count == '0;

  /* verilator lint_off UNUSEDSIGNAL */
  // the credit of the command queue is read through its ready
  logic [$clog2(CmdFifoDepth+1)-1:0] unused_count;
  assign unused_count = cmd_count;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
