// =============================================================================
// sch_dec_parse_demux.sv : slice contexts, step issue and block assembly
// =============================================================================

module sch_dec_parse_demux
  import sch_pkg::*;
  import sch_dec_parse_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // the frame set is shared, so each unit reads only part of it
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t                            frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sch_qpt_t    [ QpTableEntries-1:0] qpt,
    input  logic                              frame_init,
    output logic                              parse_done,
    // sequence
    output logic                              advance,
    input  logic        [                1:0] step,
    input  sch_tag_t                          tag,
    input  logic                              segment_end,
    input  logic        [      SliceColW-1:0] col,
    input  logic        [      BlockRowW-1:0] seg_row,
    input  logic        [      SliceRowW-1:0] slice_row,
    input  logic                              next_exists,
    input  logic                              next_switch,
    input  logic        [      SliceColW-1:0] next_col,
    input  logic                              next_fresh,
    input  logic        [      SliceRowW-1:0] next_slice_row,
    input  logic                              later_exists,
    input  logic        [      SliceColW-1:0] later_col,
    input  logic                              later_fresh,
    input  logic        [      SliceRowW-1:0] later_slice_row,
    // lookahead
    output logic                              load_valid,
    output logic        [                1:0] load_buffer,
    output logic        [      SliceColW-1:0] load_col,
    output logic        [       LinePtrW-1:0] load_line,
    output logic        [      LineByteW-1:0] load_drop,
    output logic                              release_valid,
    output logic                              release_keep,
    output logic        [     SlotCountW-1:0] consume,
    input  logic        [          HeadW-1:0] head,
    input  logic        [LookaheadCountW-1:0] head_bytes,
    // window
    output logic        [      SliceColW-1:0] base_col,
    output logic        [      SliceRowW-1:0] base_row,
    input  logic                              base_valid,
    input  logic        [       LinePtrW-1:0] base_line,
    output logic                              consumer_valid,
    output logic        [      SliceColW-1:0] consumer_col,
    output logic        [       LinePtrW-1:0] consumer_line,
    output logic                              slice_end,
    output logic        [      SliceColW-1:0] slice_end_col,
    output logic        [      SliceRowW-1:0] slice_end_row,
    // blocks
    output logic                              block_valid,
    input  logic                              block_ready,
    output sch_tag_t                          block_tag,
    output logic        [            QpW-1:0] block_qp,
    output logic        [          CostW-1:0] block_cost,
    output sch_code_t                         block_code,
    output level_high_t                       block_high,
    output logic                              overrun_pulse
);

  // ===========================================================================
  // Contexts
  // ===========================================================================

  ctx_t                 stored;
  ctx_t                 current;
  ctx_t                 step_next;
  ctx_t                 source;
  logic [ LinePtrW-1:0] upcoming_base;
  logic [ LinePtrW-1:0] later_base;

  logic                 current_loaded;
  logic                 upcoming_loaded;
  logic                 later_loaded;
  logic                 running;

  logic                 source_is_later;
  logic                 source_is_next;
  logic [SliceColW-1:0] source_col;
  logic                 source_fresh;
  logic                 source_valid;
  logic                 source_found;
  logic                 load_current;
  logic                 load_upcoming;
  logic                 load_later;
  logic                 take_upcoming;
  logic                 fire;
  logic                 switching;
  logic                 back_kept;

  // Once the next segment is found, the lookup turns to the segment after
  // it, except in the last step of a segment, when the switch needs the next
  // context from its bank.
  assign source_is_later = current_loaded && upcoming_loaded && !segment_end;
  assign source_is_next  = current_loaded && !source_is_later;

  always_comb begin
    source_col   = col;
    source_fresh = seg_row == '0;
    base_row     = slice_row;
    if (source_is_later) begin
      source_col   = later_col;
      source_fresh = later_fresh;
      base_row     = later_slice_row;
    end else if (source_is_next) begin
      source_col   = next_col;
      source_fresh = next_fresh;
      base_row     = next_slice_row;
    end
  end

  assign base_col     = source_col;
  assign source_valid = source_found && (!source_fresh || base_valid);

  // The next segment's context stays in its bank until the switch, and only
  // the base of a fresh slice is kept, because the window may move it on.
  always_comb begin
    if (source_fresh) begin
      source           = '0;
      source.bits_left = frame.budget;
      source.grant     = frame.fresh_grant;
      source.base      = (source_is_next && upcoming_loaded) ? upcoming_base : base_line;
    end else begin
      source = stored;
    end
  end

  assign switching = fire && segment_end && (next_switch || !next_exists);
  assign load_current = running && !current_loaded && source_valid;
  assign load_upcoming = running && current_loaded && !upcoming_loaded && next_exists
                      && next_switch && source_valid && !(fire && segment_end);
  assign load_later = source_is_later && !later_loaded && later_exists && source_valid;
  assign take_upcoming = switching && upcoming_loaded;

  // With two slices per row the segment after next continues the one that
  // ends, so its lookahead is kept and the load of its context skips the buffer.
  assign release_keep = frame.spr == SliceColW'(2) && seg_row != frame.segments - 1'b1;

  assign load_valid = load_current || (load_upcoming && !back_kept) || load_later;
  assign load_buffer = load_current ? 2'd0 : (load_later ? 2'd2 : 2'd1);
  assign load_col = source_col;
  assign load_line = source.base + LinePtrW'(source.byte_off >> $clog2(LineBytes));
  assign load_drop = source.byte_off[LineByteW-1:0];
  assign release_valid = switching;

  // ===========================================================================
  // Step
  // ===========================================================================

  sch_mode_e                                                   block_mode;
  logic                                                        block_two;
  logic      [SlotCountW-1:0]                                  slots;
  logic                                                        slots_ready;
  logic                                                        overrun;
  sch_mode_e                                                   hdr_mode;
  logic                                                        hdr_two;
  logic      [          15:0]                                  hdr_map;
  logic      [           4:0]                                  hdr_offset;
  logic      [   HdrLenW-1:0]                                  hdr_length;
  logic      [           2:0][GroupMaxBits-1:0]                group_bits;
  logic      [           2:0][ GroupValues-1:0][GroupLenW-1:0] starts;
  logic      [           2:0][   GroupLenW-1:0]                lengths;
  logic      [           2:0][          KW-1:0]                step_k;
  logic      [       QpW-1:0]                                  step_qp;

  sch_dec_parse_step u_step (
      .ctx        (current),
      .frame      (frame),
      .step       (step),
      .k          (step_k),
      .block_mode (block_mode),
      .block_two  (block_two),
      .head       (head),
      .head_bytes (head_bytes),
      .ctx_next   (step_next),
      .slots      (slots),
      .slots_ready(slots_ready),
      .overrun    (overrun),
      .hdr_mode   (hdr_mode),
      .hdr_two    (hdr_two),
      .hdr_map    (hdr_map),
      .hdr_offset (hdr_offset),
      .hdr_length (hdr_length),
      .group_bits (group_bits),
      .starts     (starts),
      .lengths    (lengths)
  );

  assign fire           = running && current_loaded && slots_ready && (step != 2'd3 || block_ready);
  assign advance        = fire;
  assign consume        = fire ? slots : '0;

  assign consumer_valid = running && current_loaded;
  assign consumer_col   = col;
  assign consumer_line  = current.base + LinePtrW'(current.byte_off >> $clog2(LineBytes));

  assign slice_end      = fire && segment_end && seg_row == frame.segments - 1'b1;
  assign slice_end_col  = col;
  assign slice_end_row  = slice_row;

  always_ff @(posedge clk) begin
    if (fire && step == 2'd0) begin
      block_mode <= hdr_mode;
      block_two  <= hdr_two;
    end
  end

  // ===========================================================================
  // Parsed step record
  // ===========================================================================

  // Values are decoded a clock after their step, off the step loop. A block is
  // pushed a clock after its step 3 and always finds room, because step 3
  // waits for a ready queue and nothing else pushes in between.
  typedef struct packed {
    logic [1:0]                                 step;
    sch_mode_e                                  mode;
    logic                                       two;
    logic [15:0]                                map;
    logic [4:0]                                 offset;
    logic [HdrLenW-1:0]                         hdr_len;
    logic [2:0][GroupMaxBits-1:0]               bits;
    logic [2:0][GroupValues-1:0][GroupLenW-1:0] starts;
    logic [2:0][GroupLenW-1:0]                  lengths;
    logic [2:0][KW-1:0]                         k;
    logic [QpW-1:0]                             qp;
    sch_tag_t                                   tag;
  } parsed_t;

  parsed_t parsed;
  logic    parsed_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || frame_init) begin
      parsed_valid <= 1'b0;
    end else begin
      parsed_valid <= fire;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      parsed.step    <= step;
      parsed.mode    <= (step == 2'd0) ? hdr_mode : block_mode;
      parsed.two     <= (step == 2'd0) ? hdr_two : block_two;
      parsed.map     <= hdr_map;
      parsed.offset  <= hdr_offset;
      parsed.hdr_len <= hdr_length;
      parsed.bits    <= group_bits;
      parsed.starts  <= starts;
      parsed.lengths <= lengths;
      parsed.k       <= step_k;
      parsed.qp      <= step_qp;
      parsed.tag     <= tag;
    end
  end

  // ===========================================================================
  // Block assembly
  // ===========================================================================

  level_full_t [      2:0][GroupValues-1:0] values;
  logic        [      2:0][         KW-1:0] k_used;
  sch_code_t                                code;
  sch_code_t                                code_next;
  level_high_t                              high;
  level_high_t                              high_next;
  logic        [CostW-1:0]                  cost;
  logic        [CostW-1:0]                  cost_next;

  for (genvar comp = 0; comp < 3; comp++) begin : g_group
    sch_dec_parse_group #(
        .COMP(comp)
    ) u_group (
        .bits   (parsed.bits[comp]),
        .starts (parsed.starts[comp]),
        .mode   (parsed.mode),
        .two    (parsed.two),
        .step   (parsed.step),
        .depth10(frame.depth10),
        .rate   (frame.rate),
        .k      (parsed.k[comp]),
        .values (values[comp]),
        .k_used (k_used[comp])
    );
  end

  always_comb begin
    code_next = code;
    high_next = high;
    cost_next = cost;
    if (parsed.step == 2'd0) begin
      code_next         = '0;
      high_next         = '0;
      code_next.mode    = parsed.mode;
      code_next.two     = parsed.two;
      code_next.map     = parsed.map;
      code_next.offset  = parsed.offset;
      code_next.hdr_len = parsed.hdr_len;
      cost_next         = CostW'(parsed.hdr_len);
    end
    for (int comp = 0; comp < 3; comp++) begin
      for (int v = 0; v < GroupValues; v++) begin
        code_next.comp[comp].val[GroupValues*parsed.step+v] = values[comp][v][ValW-1:0];
        high_next[comp][GroupValues*parsed.step+v] = values[comp][v][LevelFullW-1:ValW];
      end
      code_next.comp[comp].k[parsed.step] = k_used[comp];
      code_next.comp[comp].len[parsed.step] = parsed.lengths[comp];
      cost_next = cost_next + CostW'(parsed.lengths[comp]);
    end
  end

  assign block_valid = parsed_valid && parsed.step == 2'd3;
  assign block_tag   = parsed.tag;
  assign block_qp    = parsed.qp;
  assign block_cost  = cost_next;
  assign block_code  = code_next;
  assign block_high  = high_next;

  always_ff @(posedge clk) begin
    if (parsed_valid) begin
      code <= code_next;
      high <= high_next;
      cost <= cost_next;
    end
  end

  // ===========================================================================
  // k context and rate control
  // ===========================================================================

  sch_dec_parse_rate u_rate (
      .clk         (clk),
      .rst_n       (rst_n),
      .frame       (frame),
      .qpt         (qpt),
      .frame_init  (frame_init),
      .fire        (fire),
      .step        (step),
      .tag         (tag),
      .step_k      (step_k),
      .block_qp    (step_qp),
      .group_valid (parsed_valid),
      .group_step  (parsed.step),
      .group_mode  (parsed.mode),
      .group_k     (parsed.k),
      .group_values(values),
      .group_x     (parsed.tag.slice_x0 + parsed.tag.col),
      .block_valid (block_valid),
      .block_col   (parsed.tag.slice_col),
      .block_n     (parsed.tag.n),
      .block_cost  (cost_next)
  );

  // ===========================================================================
  // Context and load state
  // ===========================================================================

  // A fresh slice also waits for a bank, which takes its context at the end
  // of the segment.
  sch_dec_parse_ctx_store u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .frame_init(frame_init),
      .active    (running),
      .spr       (frame.spr),
      .col       (col),
      .lookup_col(source_col),
      .found     (source_found),
      .lookup_ctx(stored),
      .write     (fire && segment_end),
      .write_last(slice_end),
      .write_ctx (step_next)
  );

  always_ff @(posedge clk) begin
    if (load_current || take_upcoming) begin
      current <= source;
    end else if (fire) begin
      current <= step_next;
    end
    if (load_upcoming) begin
      upcoming_base <= base_line;
    end else if (switching) begin
      upcoming_base <= later_base;
    end
    if (load_later) begin
      later_base <= base_line;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_loaded  <= 1'b0;
      upcoming_loaded <= 1'b0;
      later_loaded    <= 1'b0;
      back_kept       <= 1'b0;
      running         <= 1'b0;
      parse_done      <= 1'b0;
      overrun_pulse   <= 1'b0;
    end else if (frame_init) begin
      current_loaded  <= 1'b0;
      upcoming_loaded <= 1'b0;
      later_loaded    <= 1'b0;
      back_kept       <= 1'b0;
      running         <= 1'b1;
      parse_done      <= 1'b0;
      overrun_pulse   <= 1'b0;
    end else begin
      overrun_pulse <= fire && overrun;
      if (load_upcoming) begin
        back_kept <= 1'b0;
      end
      if (switching && next_exists && release_keep) begin
        back_kept <= 1'b1;
      end
      if (load_current) begin
        current_loaded <= 1'b1;
      end
      if (load_upcoming) begin
        upcoming_loaded <= 1'b1;
      end
      if (load_later) begin
        later_loaded <= 1'b1;
      end
      if (switching) begin
        current_loaded  <= upcoming_loaded;
        upcoming_loaded <= later_loaded;
        later_loaded    <= 1'b0;
        if (!next_exists) begin
          running    <= 1'b0;
          parse_done <= 1'b1;
        end
      end
    end
  end

endmodule
