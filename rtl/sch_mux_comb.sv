// =============================================================================
// sch_mux_comb.sv : write combiner of the substream multiplexer
// =============================================================================

module sch_mux_comb
  import sch_pkg::*;
  import sch_mux_pkg::*;
#(
    parameter int WINDOW_LINES   = 10,
    parameter int ROWS_IN_FLIGHT = 2
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic          [BeatOffW-1:0]                  slice_beats,
    input  logic          [SubCount-1:0][  PortWords-1:0] item_valid,
    input  sch_mux_item_t [SubCount-1:0][  PortWords-1:0] item,
    output logic          [SubCount-1:0][QueueCountW-1:0] item_taken,
    input  logic                                          seg_valid,
    output logic                                          seg_ready,
    input  sch_mux_seg_t                                  seg,
    output logic                                          zero_push_valid,
    input  logic                                          zero_push_ready,
    output sch_mux_zero_t                                 zero_push,
    input  logic                                          zero_offer_valid,
    input  sch_mux_cmd_t                                  zero_offer,
    output logic                                          zero_take,
    input  logic                                          zero_idle,
    input  logic          [ WrSlotW-1:0]                  slot_limit,
    output logic                                          cmd_push,
    input  logic                                          cmd_space,
    output sch_mux_cmd_t                                  cmd,
    output logic                                          beat_push,
    input  logic                                          beat_space,
    output sch_mux_beat_t                                 beat
);

  localparam int Banks = 2;
  localparam int ShortW = 2 * MemDataW;
  localparam int ShortStrbW = 2 * MemStrbW;
  localparam int WordBytes = WordW / 8;

  typedef enum logic [1:0] {
    BankIdle,
    BankRun,
    BankFlush,
    BankPost
  } bank_mode_e;

  typedef enum logic [1:0] {
    EngineIdle,
    EngineBank,
    EngineShort
  } engine_e;

  typedef enum logic [1:0] {
    PostZero,
    PostRow,
    PostFrame
  } post_e;

  // ===========================================================================
  // Window banks
  // ===========================================================================

  bank_mode_e                                                mode           [Banks];
  logic                                                      current;
  logic       [   Banks-1:0]                                 bank_open;
  logic       [   Banks-1:0][   SubCount-1:0][PortWords-1:0] bank_write;
  logic       [   Banks-1:0][   SubCount-1:0][PortWords-1:0] bank_below;
  logic       [   Banks-1:0][   SubCount-1:0][PortWords-1:0] bank_above;
  logic       [   Banks-1:0]                                 bank_zero;
  logic       [   Banks-1:0]                                 bank_advance;
  logic       [   Banks-1:0][   MemDataW-1:0]                bank_data;
  logic       [   Banks-1:0][   MemStrbW-1:0]                bank_strb;
  logic       [   Banks-1:0][   BeatOffW-1:0]                bank_head;
  logic       [   Banks-1:0]                                 bank_full;
  logic       [   Banks-1:0][BurstCountW-1:0]                bank_run;
  logic       [   Banks-1:0]                                 bank_top_valid;
  logic       [   Banks-1:0][      SlotW-1:0]                bank_top;
  logic       [SubCount-1:0][  PortWords-1:0][    SlotW-1:0] port_slot;
  logic       [SubCount-1:0][  PortWords-1:0][    WordW-1:0] port_word;
  logic       [SubCount-1:0][  PortWords-1:0]                port_place;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    assign bank_write[b] = (current == 1'(b)) ? port_place : '0;

    sch_mux_window #(
        .LINES(WINDOW_LINES)
    ) u_window (
        .clk       (clk),
        .rst_n     (rst_n),
        .open      (bank_open[b]),
        .open_slot (seg.slot),
        .port_write(bank_write[b]),
        .port_slot (port_slot),
        .port_word (port_word),
        .port_below(bank_below[b]),
        .port_above(bank_above[b]),
        .zero_mark (bank_zero[b]),
        .zero_slot (seg.slot),
        .advance   (bank_advance[b]),
        .head_data (bank_data[b]),
        .head_strb (bank_strb[b]),
        .head_beat (bank_head[b]),
        .run_full  (bank_full[b]),
        .run_beats (bank_run[b]),
        .top_valid (bank_top_valid[b]),
        .top_slot  (bank_top[b])
    );
  end

  // ===========================================================================
  // Ports
  // ===========================================================================

  logic                running;
  logic [SubCount-1:0] done;
  logic [SubCount-1:0] pending;
  logic [SubCount-1:0] marker;
  logic [SubCount-1:0] segment_done;
  logic [SubCount-1:0] has_word;
  logic [SubCount-1:0] below;
  logic [SubCount-1:0] above;
  logic [SubCount-1:0] place;
  logic [SubCount-1:0] has_second;
  logic [SubCount-1:0] below_second;
  logic [SubCount-1:0] above_second;
  logic [SubCount-1:0] place_second;
  logic [SubCount-1:0] short_want;
  logic [SubCount-1:0] short_grant;
  logic [SubCount-1:0] moved;
  logic [SubCount-1:0] moved_two;
  logic                short_valid;
  logic                short_clear;
  logic                open_now;
  logic                close_now;

  assign running = mode[current] == BankRun;

  // A port offers the first two items of its queue. The second word is
  // placed only beside the first and only from the same segment.
  always_comb begin
    for (int p = 0; p < SubCount; p++) begin
      pending[p]    = running && !done[p];
      marker[p]     = pending[p] && item_valid[p][0] && !item[p][0].has_word;
      has_word[p]   = pending[p] && item_valid[p][0] && item[p][0].has_word;
      has_second[p] = has_word[p] && !item[p][0].last && item_valid[p][1] && item[p][1].has_word;
      for (int w = 0; w < PortWords; w++) begin
        port_slot[p][w] = item[p][w].slot;
        port_word[p][w] = item[p][w].word;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < SubCount; p++) begin
      below[p] = bank_below[current][p][0];
      above[p] = bank_above[current][p][0];
      below_second[p] = bank_below[current][p][1];
      above_second[p] = bank_above[current][p][1];
      place[p] = has_word[p] && !below[p] && !above[p];
      short_want[p] = has_word[p] && below[p];
      place_second[p] = place[p] && has_second[p] && !below_second[p] && !above_second[p];
      port_place[p] = {place_second[p], place[p]};
    end
  end

  // one word a cycle into the short burst register, header first
  always_comb begin
    logic taken;
    taken = short_valid;
    for (int p = 0; p < SubCount; p++) begin
      short_grant[p] = short_want[p] && !taken;
      taken = taken || short_want[p];
    end
  end

  always_comb begin
    for (int p = 0; p < SubCount; p++) begin
      moved[p]     = place[p] || short_grant[p];
      moved_two[p] = place_second[p];
      if (moved_two[p]) begin
        item_taken[p]   = 2'd2;
        segment_done[p] = item[p][1].last;
      end else begin
        item_taken[p]   = QueueCountW'(moved[p] || marker[p]);
        segment_done[p] = (moved[p] || marker[p]) && item[p][0].last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || open_now) begin
      done <= '0;
    end else begin
      done <= done | segment_done;
    end
  end

  // ===========================================================================
  // Segment open and close
  // ===========================================================================

  localparam int RowsW = $clog2(ROWS_IN_FLIGHT + 1);

  logic  [    RowsW-1:0] rows_open;
  logic                  frame_hold;
  logic                  frame_end_sent;
  logic  [SliceIdxW-1:0] run_slice;
  logic  [SliceRowW-1:0] run_row;
  logic                  flush_bank;
  logic  [SliceIdxW-1:0] flush_slice;
  logic  [SliceRowW-1:0] flush_row;
  logic                  flush_has;
  logic  [ BeatOffW-1:0] flush_end;
  logic  [    SlotW-1:0] end_slot;
  logic                  end_zero;
  logic                  end_row;
  logic                  end_frame;
  post_e                 post_step;
  logic                  post_last;

  assign open_now = mode[current] == BankIdle && seg_valid && !seg.last && !frame_hold &&
      !(seg.row_first && rows_open >= RowsW'(ROWS_IN_FLIGHT));
  // A segment may close in the clock in which the other bank finishes its
  // last post step.
  assign close_now = running && &done && seg_valid && seg.last &&
      (mode[!current] == BankIdle || (flush_bank != current && post_last));
  assign seg_ready = open_now || close_now;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_open[b] = open_now && current == 1'(b);
      bank_zero[b] = close_now && current == 1'(b) && seg.slice_last &&
          seg.slot[LineSlotW-1:0] != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (open_now) begin
      run_slice <= seg.slice;
      run_row   <= seg.row;
    end
  end

  // At slice end the data runs to the last byte below the next slot, else to
  // the highest slot placed in the segment.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_bank <= 1'b0;
      flush_has  <= 1'b0;
      end_zero   <= 1'b0;
      end_row    <= 1'b0;
      end_frame  <= 1'b0;
    end else if (close_now) begin
      flush_bank  <= current;
      flush_slice <= run_slice;
      flush_row   <= run_row;
      end_slot    <= seg.slot;
      end_zero    <= seg.slice_last && slot_clear_beat(seg.slot) < slice_beats;
      end_row     <= seg.row_last;
      end_frame   <= seg.frame_last;
      if (seg.slice_last) begin
        flush_has <= seg.slot != '0;
        flush_end <= slot_last_beat(seg.slot - 1'b1);
      end else begin
        flush_has <= bank_top_valid[current];
        flush_end <= slot_last_beat(bank_top[current]);
      end
    end
  end

  // ===========================================================================
  // Command engine
  // ===========================================================================

  engine_e                   engine;
  logic                      engine_bank;
  logic    [BurstCountW-1:0] engine_left;
  logic                      short_part;
  logic    [      SlotW-1:0] short_slot;
  logic    [      WordW-1:0] short_word;
  logic    [  SliceIdxW-1:0] short_slice;
  logic    [  SliceRowW-1:0] short_row;
  logic                      flush_pending;
  logic                      run_pending;
  logic    [   BeatOffW-1:0] flush_span;
  logic    [BurstCountW-1:0] flush_beats;
  logic    [BurstCountW-1:0] run_beats;
  logic                      short_two;
  logic    [     ShortW-1:0] short_wide;
  logic    [ ShortStrbW-1:0] short_strb;
  logic                      choose_flush;
  logic                      choose_run;
  logic                      choose_short;
  logic                      choose_zero;
  logic                      flush_skip;

  assign flush_pending = mode[flush_bank] == BankFlush && flush_has &&
      bank_head[flush_bank] <= flush_end;
  assign run_pending = running && (bank_full[current] || |(has_word & above));

  assign flush_span = flush_end - bank_head[flush_bank];
  assign flush_beats = (flush_span >= BeatOffW'(BurstBeats - 1)) ? BurstCountW'(BurstBeats) :
      BurstCountW'(flush_span + 1'b1);
  assign run_beats = bank_run[current];

  // A write command holds two of the agent's write slots until slot_limit
  // gives them back. A zero fill goes only if ZeroReserve slots stay free
  // after its own two, so it never waits for a slot in the agent ahead of the
  // data, and the next data burst finds one. The flag is registered from this
  // clock's push and the limit one clock old, which only errs low.
  localparam int ZeroReserve = 2;
  localparam int ZeroRoom = ZeroReserve + 2;

  logic        [  WrSlotW-1:0] slot_used;
  logic signed [  WrSlotW-1:0] slot_free;
  logic                        write_push;
  logic                        room_stay;
  logic                        room_after;
  logic                        zero_room;
  logic        [BurstLenW-1:0] zero_gap;
  logic                        zero_ready;

  assign slot_free = slot_limit - slot_used;
  assign write_push = choose_flush || choose_run || choose_short ||
      (choose_zero && zero_offer.kind == WrZero);
  assign room_stay = slot_free >= $signed(WrSlotW'(ZeroRoom));
  assign room_after = slot_free >= $signed(WrSlotW'(ZeroRoom + 2));
  assign zero_ready = zero_room && zero_gap == '0 || zero_offer.kind != WrZero;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_used <= '0;
      zero_room <= 1'b0;
    end else begin
      slot_used <= slot_used + (write_push ? WrSlotW'(2) : '0);
      zero_room <= write_push ? room_after : room_stay;
    end
  end

  // The agent writes the beats of a fill on the data channel, one a clock. The
  // next fill waits until those beats can have left, so that fills alone
  // never keep the channel busy for longer than one fill.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zero_gap <= '0;
    end else if (choose_zero && zero_offer.kind == WrZero) begin
      zero_gap <= zero_offer.len;
    end else if (zero_gap != '0) begin
      zero_gap <= zero_gap - 1'b1;
    end
  end

  // A closed window gets no more words, so a head beat without a strobe is
  // dropped there instead of being sent empty.
  assign flush_skip = engine == EngineIdle && flush_pending && bank_strb[flush_bank] == '0;

  // Data bursts go first. Zero fills and row marks fill the idle cycles.
  always_comb begin
    logic free;
    free = engine == EngineIdle && cmd_space;
    choose_flush = free && flush_pending && !flush_skip;
    choose_run = free && !flush_pending && run_pending;
    choose_short = free && !flush_pending && !run_pending && short_valid;
    choose_zero = free && !flush_pending && !run_pending && !short_valid && zero_offer_valid
        && zero_ready;
  end

  assign zero_take  = choose_zero;
  assign cmd_push   = choose_flush || choose_run || choose_short || choose_zero;

  // short burst placement of one word
  assign short_two  = slot_byte(short_slot[LineSlotW-1:0]) > 4'(MemStrbW - WordBytes);
  assign short_wide = ShortW'(short_word) << (8 * int'(slot_byte(short_slot[LineSlotW-1:0])));
  assign short_strb = ShortStrbW'({WordBytes{1'b1}}) << slot_byte(short_slot[LineSlotW-1:0]);

  always_comb begin
    cmd.kind  = WrData;
    cmd.slice = run_slice;
    cmd.row   = run_row;
    cmd.beat  = bank_head[current];
    cmd.len   = BurstLenW'(run_beats - 1'b1);
    if (choose_flush) begin
      cmd.slice = flush_slice;
      cmd.row   = flush_row;
      cmd.beat  = bank_head[flush_bank];
      cmd.len   = BurstLenW'(flush_beats - 1'b1);
    end else if (choose_short) begin
      cmd.slice = short_slice;
      cmd.row   = short_row;
      cmd.beat  = slot_first_beat(short_slot);
      cmd.len   = BurstLenW'(short_two);
    end else if (choose_zero) begin
      cmd = zero_offer;
    end
  end

  always_comb begin
    bank_advance = '0;
    beat_push    = 1'b0;
    short_clear  = 1'b0;
    beat.last    = 1'b0;
    beat.data    = bank_data[engine_bank];
    beat.strb    = bank_strb[engine_bank];
    case (engine)
      EngineBank: begin
        beat_push = beat_space;
        bank_advance[engine_bank] = beat_space;
        beat.last = engine_left == BurstCountW'(1);
      end
      EngineShort: begin
        beat_push   = beat_space;
        beat.last   = short_part == short_two;
        short_clear = beat_space && beat.last;
        beat.data   = short_part ? short_wide[MemDataW+:MemDataW] : short_wide[0+:MemDataW];
        beat.strb   = short_part ? short_strb[MemStrbW+:MemStrbW] : short_strb[0+:MemStrbW];
      end
      default: bank_advance[flush_bank] = flush_skip;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine      <= EngineIdle;
      engine_bank <= 1'b0;
      engine_left <= '0;
      short_part  <= 1'b0;
    end else begin
      case (engine)
        EngineIdle: begin
          short_part <= 1'b0;
          if (choose_flush) begin
            engine      <= EngineBank;
            engine_bank <= flush_bank;
            engine_left <= flush_beats;
          end else if (choose_run) begin
            engine      <= EngineBank;
            engine_bank <= current;
            engine_left <= run_beats;
          end else if (choose_short) begin
            engine <= EngineShort;
          end
        end
        EngineBank: begin
          if (beat_space) begin
            engine_left <= engine_left - 1'b1;
            if (engine_left == BurstCountW'(1)) begin
              engine <= EngineIdle;
            end
          end
        end
        EngineShort: begin
          if (beat_space) begin
            short_part <= 1'b1;
            if (short_clear) begin
              engine <= EngineIdle;
            end
          end
        end
        default: engine <= EngineIdle;
      endcase
    end
  end

  // ===========================================================================
  // Short burst register
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      short_valid <= 1'b0;
    end else if (short_clear) begin
      short_valid <= 1'b0;
    end else if (|short_grant) begin
      short_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < SubCount; p++) begin
      if (short_grant[p]) begin
        short_slot  <= port_slot[p][0];
        short_word  <= port_word[p][0];
        short_slice <= run_slice;
        short_row   <= run_row;
      end
    end
  end

  // ===========================================================================
  // Bank modes and the slice end
  // ===========================================================================

  logic                flush_done;
  logic                post_wait;
  logic                post_next;
  logic [BeatOffW-1:0] zero_first;

  assign flush_done = mode[flush_bank] == BankFlush && !flush_pending &&
      !(engine == EngineBank && engine_bank == flush_bank);
  assign zero_first = slot_clear_beat(end_slot);

  // Post steps with nothing to push are skipped in the same clock, so a bank
  // that only ends a segment is idle one clock after its flush.
  post_e post_now;
  logic  post_more;


  always_comb begin
    post_now = post_step;
    if (post_now == PostZero && !end_zero) begin
      post_now = PostRow;
    end
    if (post_now == PostRow && !end_row) begin
      post_now = PostFrame;
    end
    post_more = (post_now == PostZero && (end_row || end_frame)) ||
        (post_now == PostRow && end_frame);
  end

  // The row mark waits for the last short burst, so it follows every write.
  always_comb begin
    zero_push_valid = 1'b0;
    zero_push.kind  = ZeroFill;
    zero_push.slice = flush_slice;
    zero_push.row   = flush_row;
    zero_push.beat  = zero_first;
    post_wait       = 1'b0;
    if (mode[flush_bank] == BankPost) begin
      case (post_now)
        PostZero: zero_push_valid = 1'b1;
        PostRow: begin
          zero_push.kind  = ZeroRowEnd;
          post_wait       = short_valid;
          zero_push_valid = !short_valid;
        end
        default: begin
          zero_push.kind  = ZeroFrameEnd;
          zero_push_valid = end_frame;
        end
      endcase
    end
    post_next = mode[flush_bank] == BankPost && !post_wait && (!zero_push_valid || zero_push_ready);
    post_last = post_next && !post_more;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < Banks; b++) begin
        mode[b] <= BankIdle;
      end
      current   <= 1'b0;
      post_step <= PostZero;
    end else begin
      if (post_last) begin
        mode[flush_bank] <= BankIdle;
      end else if (post_next) begin
        post_step <= (post_now == PostZero) ? PostRow : PostFrame;
      end
      if (open_now) begin
        mode[current] <= BankRun;
      end
      if (close_now) begin
        mode[current] <= BankFlush;
        current       <= !current;
      end
      if (flush_done) begin
        mode[flush_bank] <= BankPost;
        post_step        <= PostZero;
      end
    end
  end

  // A slice row stays open from its first segment to its row mark. The memory
  // agent tracks only a few open rows and holds a write that would open one
  // more, so a new row waits here while the older rows' marks are queued
  // behind zero fills. Otherwise the held write would block those marks.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_open <= '0;
    end else begin
      rows_open <= rows_open + RowsW'(open_now && seg.row_first) -
          RowsW'(choose_zero && zero_offer.kind == WrRowEnd);
    end
  end

  // The next frame waits until its frame mark has left the zero queue.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_hold     <= 1'b0;
      frame_end_sent <= 1'b0;
    end else begin
      if (close_now && seg.frame_last) begin
        frame_hold <= 1'b1;
      end
      if (post_next && post_now == PostFrame && end_frame) begin
        frame_end_sent <= 1'b1;
      end
      if (frame_end_sent && zero_idle && engine == EngineIdle) begin
        frame_hold     <= 1'b0;
        frame_end_sent <= 1'b0;
      end
    end
  end

endmodule
