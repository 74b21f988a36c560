// =============================================================================
// sch_mux.sv : substream multiplexer and write combiner
// =============================================================================

module sch_mux
  import sch_pkg::*;
  import sch_mux_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter int WINDOW_LINES  = 10,
    parameter int BALANCE_DEPTH = 24,
    parameter int HEADER_DEPTH  = 8,
    parameter int SEGMENT_DEPTH = 8,
    parameter int ZERO_DEPTH    = 256,
    parameter int OUTPUT_DEPTH  = 2,
    parameter int BEAT_DEPTH    = 8,
    parameter int ROWS_IN_FLIGHT = 2
) (
    input logic           clk,
    input logic           rst_n,
          sch_step_if.dst step,
          sch_cfg_if.dst  cfg,
          sch_wr_if.src   wr
);

  localparam int SegW = $bits(sch_mux_seg_t);
  localparam int CmdW = $bits(sch_mux_cmd_t);
  localparam int BeatEntryW = $bits(sch_mux_beat_t);

  // ===========================================================================
  // Step register
  // ===========================================================================

  logic                                    alive;
  logic                                    held;
  logic                                    fire;
  logic [ SliceIdxW-1:0]                   held_slice;
  logic [ SliceColW-1:0]                   held_col;
  logic [ SliceRowW-1:0]                   held_row;
  logic                                    held_first_block;
  logic                                    held_seg_first;
  logic                                    held_seg_last;
  logic                                    held_slice_last;
  logic                                    held_row_last;
  logic                                    held_row_first;
  logic [ SliceColW-1:0]                   first_col;
  logic                                    held_frame_last;
  logic [           1:0]                   held_step;
  logic [HdrMaxBits-1:0]                   held_hdr;
  logic [   HdrLenW-1:0]                   held_hdr_len;
  logic [ CompCount-1:0][GroupMaxBits-1:0] held_data;
  logic [ CompCount-1:0][   GroupLenW-1:0] held_len;

  assign step.ready = alive && (!held || fire);

  // A partial update starts each slice row at the window's first column
  assign first_col  = cfg.win.partial ? cfg.win.win_col0 : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alive <= 1'b0;
      held  <= 1'b0;
    end else begin
      alive <= 1'b1;
      if (step.ready) begin
        held <= step.valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step.valid && step.ready) begin
      held_slice       <= step.tag.slice;
      held_col         <= step.tag.slice_col;
      held_row         <= step.tag.slice_row;
      held_first_block <= step.tag.n == '0;
      held_seg_first   <= step.tag.seg_first;
      held_seg_last    <= step.tag.seg_last;
      held_slice_last  <= step.tag.slice_last;
      held_row_last    <= step.tag.row_last;
      held_row_first   <= step.tag.slice_col == first_col && step.tag.row == '0;
      held_frame_last  <= step.tag.frame_last;
      held_step        <= step.step;
      held_hdr         <= step.hdr;
      held_hdr_len     <= step.hdr_len;
      held_data        <= step.data;
      held_len         <= step.len;
    end
  end

  logic slice_start;
  logic segment_start;
  logic segment_end;
  logic slice_end;

  assign slice_start   = held_first_block && held_step == 2'd0;
  assign segment_start = held_seg_first && held_step == 2'd0;
  assign segment_end   = held_seg_last && held_step == 2'd3;
  assign slice_end     = held_slice_last && held_step == 2'd3;

  // ===========================================================================
  // Slot model and funnels
  // ===========================================================================

  logic [     SubCount-1:0][               1:0]            grant;
  logic [     SubCount-1:0][         SlotW-1:0]            first_slot;
  logic [        SlotW-1:0]                                slot_before;
  logic [        SlotW-1:0]                                slot_after;
  logic [     SubCount-1:0]                                oldest_valid;
  logic [     SubCount-1:0][         SlotW-1:0]            oldest_slot;
  logic [     SubCount-1:0][   QueueCountW-1:0]            made_count;
  logic [HdrQueueDepth-1:0][         WordW-1:0]            hdr_words;
  logic [HdrQueueDepth-1:0][         SlotW-1:0]            hdr_slots;
  logic [    CompCount-1:0][CompQueueDepth-1:0][WordW-1:0] comp_words;
  logic [    CompCount-1:0][CompQueueDepth-1:0][SlotW-1:0] comp_slots;

  // ===========================================================================
  // Context store
  // ===========================================================================

  localparam int ContextW = $bits(sch_mux_context_t);

  sch_mux_context_t                 held_context;
  sch_mux_context_t                 next_context;
  logic                             context_found;
  logic             [SliceColW-1:0] last_col;

  assign last_col = cfg.win.partial ? cfg.win.win_col1 : cfg.fmt.spr - 1'b1;

  sch_mux_context #(
      .WIDTH(ContextW)
  ) u_context (
      .clk          (clk),
      .rst_n        (rst_n),
      .first_col    (first_col),
      .last_col     (last_col),
      .held         (held),
      .held_col     (held_col),
      .fire         (fire),
      .segment_start(segment_start),
      .segment_end  (segment_end),
      .slice_end    (slice_end),
      .frame_end    (held_frame_last && segment_end),
      .updated      (next_context),
      .found        (context_found),
      .current      (held_context)
  );

  sch_mux_slots #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT)
  ) u_slots (
      .held_context(held_context.slots),
      .next_context(next_context.slots),
      .slice_start (slice_start),
      .step        (held_step),
      .hdr_len     (held_hdr_len),
      .len         (held_len),
      .budget      (cfg.fmt.budget),
      .depth10     (cfg.fmt.depth10),
      .grant       (grant),
      .first_slot  (first_slot),
      .slot_before (slot_before),
      .slot_after  (slot_after)
  );

  sch_mux_funnel #(
      .CHUNK_BITS  (HdrMaxBits),
      .LENGTH_WIDTH(HdrLenW),
      .QUEUE_DEPTH (HdrQueueDepth)
  ) u_hdr_funnel (
      .held_context(held_context.hdr),
      .next_context(next_context.hdr),
      .slice_start (slice_start),
      .slice_end   (slice_end),
      .chunk       (held_hdr),
      .length      (held_step == 2'd0 ? held_hdr_len : '0),
      .grant       (grant[SubH]),
      .first_slot  (first_slot[SubH]),
      .oldest_valid(oldest_valid[SubH]),
      .oldest_slot (oldest_slot[SubH]),
      .word_count  (made_count[SubH]),
      .words       (hdr_words),
      .slots       (hdr_slots)
  );

  for (genvar c = 0; c < CompCount; c++) begin : g_comp
    sch_mux_funnel #(
        .CHUNK_BITS  (GroupMaxBits),
        .LENGTH_WIDTH(GroupLenW),
        .QUEUE_DEPTH (CompQueueDepth)
    ) u_funnel (
        .held_context(held_context.comp[c]),
        .next_context(next_context.comp[c]),
        .slice_start (slice_start),
        .slice_end   (slice_end),
        .chunk       (held_data[c]),
        .length      (held_len[c]),
        .grant       (grant[c+1]),
        .first_slot  (first_slot[c+1]),
        .oldest_valid(oldest_valid[c+1]),
        .oldest_slot (oldest_slot[c+1]),
        .word_count  (made_count[c+1]),
        .words       (comp_words[c]),
        .slots       (comp_slots[c])
    );
  end

  // The window of a segment restarts at its oldest waiting component slot.
  logic [SlotW-1:0] restart_slot;

  always_comb begin
    restart_slot = slot_before;
    for (int s = 1; s < SubCount; s++) begin
      if (oldest_valid[s] && oldest_slot[s] < restart_slot) begin
        restart_slot = oldest_slot[s];
      end
    end
  end

  // ===========================================================================
  // Word queues and segment FIFO
  // ===========================================================================

  // FIFO levels are left open, since flow control uses the ready signals only.
  /* verilator lint_off PINCONNECTEMPTY */

  logic          [SubCount-1:0]                     push_ready;
  logic          [SubCount-1:0][   QueueCountW-1:0] push_count;
  sch_mux_item_t [SubCount-1:0][CompQueueDepth-1:0] push_item;
  logic          [SubCount-1:0][     PortWords-1:0] item_valid;
  sch_mux_item_t [SubCount-1:0][     PortWords-1:0] item;
  logic          [SubCount-1:0][   QueueCountW-1:0] item_taken;
  logic                                             seg_push_ready;
  logic                                             seg_valid;
  logic                                             seg_ready;
  logic          [    SegW-1:0]                     seg_data;
  sch_mux_seg_t                                     seg_entry;

  assign fire = held && context_found && &push_ready && seg_push_ready;

  // items of the fired step
  always_comb begin
    logic [SubCount-1:0][CompQueueDepth-1:0][WordW-1:0] words;
    logic [SubCount-1:0][CompQueueDepth-1:0][SlotW-1:0] slots;
    logic [QueueCountW-1:0] last_index;
    words = '0;
    slots = '0;
    for (int k = 0; k < HdrQueueDepth; k++) begin
      words[SubH][k] = hdr_words[k];
      slots[SubH][k] = hdr_slots[k];
    end
    for (int c = 0; c < CompCount; c++) begin
      words[c+1] = comp_words[c];
      slots[c+1] = comp_slots[c];
    end
    for (int p = 0; p < SubCount; p++) begin
      last_index = (made_count[p] == '0) ? '0 : made_count[p] - 1'b1;
      if (!fire) begin
        push_count[p] = '0;
      end else if (made_count[p] != '0) begin
        push_count[p] = made_count[p];
      end else begin
        push_count[p] = QueueCountW'(segment_end);
      end
      for (int k = 0; k < CompQueueDepth; k++) begin
        push_item[p][k].last     = segment_end && QueueCountW'(k) == last_index;
        push_item[p][k].has_word = made_count[p] != '0;
        push_item[p][k].slot     = slots[p][k];
        push_item[p][k].word     = words[p][k];
      end
    end
  end

  // A queue holds single words, so a step that completes one word takes one
  // item and not the room of the most a step can complete. Items move toward
  // the head, so the two that the combiner reads come straight from flops.
  for (genvar p = 0; p < SubCount; p++) begin : g_queue
    localparam int Depth = (p == int'(SubH)) ? HEADER_DEPTH : BALANCE_DEPTH;
    localparam int CountW = $clog2(Depth + 1);

    if (Depth < CompQueueDepth) begin : g_bad_depth
      $error("sch_mux: a word queue must hold the items of one step");
    end

    sch_mux_item_t              items      [Depth];
    logic          [CountW-1:0] count;
    logic          [CountW-1:0] kept;
    logic          [CountW-1:0] count_next;
    logic                       ready;

    // Shifts only read inside the kept items, the clip keeps the index legal.
    function automatic int inside_queue(int index);
      return index < Depth ? index : Depth - 1;
    endfunction

    assign kept       = count - CountW'(item_taken[p]);
    assign count_next = kept + CountW'(push_count[p]);

    always_ff @(posedge clk) begin
      for (int i = 0; i < Depth; i++) begin
        if (CountW'(i) < kept) begin
          if (item_taken[p] == 2'd2) begin
            items[i] <= items[inside_queue(i+2)];
          end else if (item_taken[p] == 2'd1) begin
            items[i] <= items[inside_queue(i+1)];
          end
        end else begin
          for (int k = 0; k < CompQueueDepth; k++) begin
            if (CountW'(i) - kept == CountW'(k) && QueueCountW'(k) < push_count[p]) begin
              items[i] <= push_item[p][k];
            end
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count <= '0;
        ready <= 1'b0;
      end else begin
        count <= count_next;
        ready <= count_next <= CountW'(Depth - CompQueueDepth);
      end
    end

    assign push_ready[p]    = ready;
    assign item_valid[p][0] = count != '0;
    assign item_valid[p][1] = count > CountW'(1);
    assign item[p][0]       = items[0];
    assign item[p][1]       = items[1];
  end

  sch_mux_seg_t seg_in;

  always_comb begin
    seg_in.last       = segment_end;
    seg_in.slice      = held_slice;
    seg_in.row        = held_row;
    seg_in.slot       = segment_end ? slot_after : restart_slot;
    seg_in.row_first  = held_row_first && segment_start;
    seg_in.slice_last = slice_end;
    seg_in.row_last   = held_row_last && segment_end;
    seg_in.frame_last = held_frame_last && segment_end;
  end

  sch_fifo #(
      .WIDTH(SegW),
      .DEPTH(SEGMENT_DEPTH)
  ) u_segments (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire && (segment_start || segment_end)),
      .in_ready (seg_push_ready),
      .in_data  (seg_in),
      .out_valid(seg_valid),
      .out_ready(seg_ready),
      .out_data (seg_data),
      .count    ()
  );

  assign seg_entry = sch_mux_seg_t'(seg_data);

  // ===========================================================================
  // Write combiner and zero queue
  // ===========================================================================

  logic          zero_push_valid;
  logic          zero_push_ready;
  sch_mux_zero_t zero_push;
  logic          zero_offer_valid;
  sch_mux_cmd_t  zero_offer;
  logic          zero_take;
  logic          zero_idle;
  logic          cmd_push;
  logic          cmd_space;
  sch_mux_cmd_t  cmd;
  logic          beat_push;
  logic          beat_space;
  sch_mux_beat_t beat;

  sch_mux_comb #(
      .WINDOW_LINES  (WINDOW_LINES),
      .ROWS_IN_FLIGHT(ROWS_IN_FLIGHT)
  ) u_comb (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_beats     (cfg.fmt.slice_beats),
      .item_valid      (item_valid),
      .item            (item),
      .item_taken      (item_taken),
      .seg_valid       (seg_valid),
      .seg_ready       (seg_ready),
      .seg             (seg_entry),
      .zero_push_valid (zero_push_valid),
      .zero_push_ready (zero_push_ready),
      .zero_push       (zero_push),
      .zero_offer_valid(zero_offer_valid),
      .zero_offer      (zero_offer),
      .zero_take       (zero_take),
      .zero_idle       (zero_idle),
      .slot_limit      (wr.slot_limit),
      .cmd_push        (cmd_push),
      .cmd_space       (cmd_space),
      .cmd             (cmd),
      .beat_push       (beat_push),
      .beat_space      (beat_space),
      .beat            (beat)
  );

  sch_mux_zero #(
      .DEPTH(ZERO_DEPTH)
  ) u_zero (
      .clk        (clk),
      .rst_n      (rst_n),
      .slice_beats(cfg.fmt.slice_beats),
      .push_valid (zero_push_valid),
      .push_ready (zero_push_ready),
      .push_entry (zero_push),
      .offer_valid(zero_offer_valid),
      .offer      (zero_offer),
      .take       (zero_take),
      .idle       (zero_idle),
      .count      ()
  );

  // ===========================================================================
  // Output queues
  // ===========================================================================

  logic          [      CmdW-1:0] cmd_out;
  logic          [BeatEntryW-1:0] beat_out;
  sch_mux_cmd_t                   cmd_head;
  sch_mux_beat_t                  beat_head;

  sch_fifo #(
      .WIDTH(CmdW),
      .DEPTH(OUTPUT_DEPTH)
  ) u_cmd_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_push),
      .in_ready (cmd_space),
      .in_data  (cmd),
      .out_valid(wr.cmd_valid),
      .out_ready(wr.cmd_ready),
      .out_data (cmd_out),
      .count    ()
  );

  sch_fifo #(
      .WIDTH(BeatEntryW),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_push),
      .in_ready (beat_space),
      .in_data  (beat),
      .out_valid(wr.w_valid),
      .out_ready(wr.w_ready),
      .out_data (beat_out),
      .count    ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign cmd_head     = sch_mux_cmd_t'(cmd_out);
  assign beat_head    = sch_mux_beat_t'(beat_out);
  assign wr.cmd_type  = cmd_head.kind;
  assign wr.cmd_slice = cmd_head.slice;
  assign wr.cmd_row   = cmd_head.row;
  assign wr.cmd_beat  = cmd_head.beat;
  assign wr.cmd_len   = cmd_head.len;
  assign wr.w_data    = beat_head.data;
  assign wr.w_strb    = beat_head.strb;
  assign wr.w_last    = beat_head.last;

endmodule
