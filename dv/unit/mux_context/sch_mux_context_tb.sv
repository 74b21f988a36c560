// =============================================================================
// sch_mux_context_tb.sv : mux context store against a column model
// =============================================================================

module sch_mux_context_tb
  import sch_pkg::*;
#(
    parameter int WIDTH       = 530,
    parameter int SHORT       = 0,
    parameter int FRAMES      = 300,
    parameter int MAX_COLUMNS = 6
);

  localparam int Columns = 2 ** SliceColW;
  localparam int JobLimit = 20;
  localparam int WaitLimit = 2 * JobLimit + 4;
  localparam int ResetOdds = 3000;
  localparam int ErrorLimit = 10;
  localparam int CycleLimit = 400 * FRAMES + 20000;

  logic                 clk;
  logic                 rst_n;
  logic [SliceColW-1:0] first_col;
  logic [SliceColW-1:0] last_col;
  logic                 held;
  logic [SliceColW-1:0] held_col;
  logic                 fire;
  logic                 segment_start;
  logic                 segment_end;
  logic                 slice_end;
  logic                 frame_end;
  logic [    WIDTH-1:0] updated;
  logic                 found;
  logic [    WIDTH-1:0] current;

  sch_mux_context #(
      .WIDTH(WIDTH)
  ) u_dut (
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
      .frame_end    (frame_end),
      .updated      (updated),
      .found        (found),
      .current      (current)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= CycleLimit) begin
      $display("FAIL sch_mux_context_tb: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  int unsigned errors = 0;

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_mux_context_tb: cycle %0d: %s", cycle, message);
    $error("%s", message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "too many errors");
    end
  endtask

  // ===========================================================================
  // Frame plan
  // ===========================================================================

  typedef struct {
    logic [SliceColW-1:0] col;
    bit                   segment_start;
    bit                   segment_end;
    bit                   slice_end;
    bit                   frame_end;
  } step_t;

  step_t                 steps         [$];
  int                    frame_columns;
  logic  [SliceColW-1:0] frame_first;
  logic  [SliceColW-1:0] frame_last;

  function automatic bit chance(input int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  function automatic logic [WIDTH-1:0] random_context();
    logic [WIDTH+31:0] bits;
    for (int word = 0; word * 32 < WIDTH; word++) begin
      bits[word*32+:32] = $urandom();
    end
    return bits[WIDTH-1:0];
  endfunction

  // A segment is one block row of a slice, four steps to a block, unless the
  // short scenario asks for segments of one to three steps.
  function automatic int segment_steps();
    if (SHORT != 0) return chance(60) ? 1 : $urandom_range(3, 2);
    return 4 * $urandom_range(4, 1);
  endfunction

  // Slice columns run from the first of the window to the last, in every
  // segment row of every slice row.
  task automatic plan_frame();
    int slice_rows;
    int segments;
    int length;
    step_t step;

    frame_columns = $urandom_range(MAX_COLUMNS, 1);
    frame_first = SliceColW'($urandom_range(Columns - frame_columns));
    frame_last = SliceColW'(frame_first + frame_columns - 1);
    slice_rows = $urandom_range(2, 1);
    segments = $urandom_range(3, 1);
    steps.delete();
    for (int slice_row = 0; slice_row < slice_rows; slice_row++) begin
      for (int row = 0; row < segments; row++) begin
        for (int column = 0; column < frame_columns; column++) begin
          length = segment_steps();
          for (int index = 0; index < length; index++) begin
            step.col = SliceColW'(frame_first + column);
            step.segment_start = index == 0;
            step.segment_end = index == length - 1;
            step.slice_end = step.segment_end && row == segments - 1;
            step.frame_end     = step.slice_end && slice_row == slice_rows - 1 &&
                column == frame_columns - 1;
            steps.push_back(step);
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Column model
  // ===========================================================================

  // The value each column was last given, kept while its slice is open. The
  // first step of a slice takes a fresh context, so nothing is expected there.
  logic        [WIDTH-1:0] value              [Columns];
  bit                      open_column        [Columns];

  int unsigned             data_checks = 0;
  int unsigned             waits = 0;
  int unsigned             longest_wait = 0;
  int unsigned             words_written = 0;
  int unsigned             words_read = 0;
  int unsigned             quiet_frames = 0;
  int unsigned             resets = 0;
  int unsigned             segment_resets = 0;
  int unsigned             open_choices = 0;
  int unsigned             frames_done = 0;

  task automatic clear_model();
    foreach (open_column[c]) open_column[c] = 1'b0;
  endtask

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================

  int unsigned seed;
  int          index;
  int          gap;
  int          reset_left;
  bit          small_run;
  bit          fired;
  int unsigned wait_cycles;

  task automatic account();
    if (!rst_n || !fired) return;
    value[held_col] = updated;
    open_column[held_col] = !slice_end;
    if (frame_end) begin
      frames_done++;
      if (frame_columns <= 3 && small_run) quiet_frames++;
      small_run = frame_columns <= 3;
      plan_frame();
      index = 0;
      gap   = $urandom_range(6);
    end else begin
      index++;
      gap = chance(20) ? $urandom_range(3, 1) : 0;
    end
  endtask

  // With at most three columns every column keeps its bank, so the SRAM stays
  // idle once a frame of at most three columns has followed another.
  task automatic check_outputs();
    if (!rst_n) return;
    if (u_dut.ram_en === 1'b1) begin
      if (u_dut.ram_we === 1'b1) words_written++;
      else words_read++;
      if (frame_columns <= 3 && small_run) begin
        fail($sformatf(
             "SRAM %s with %0d columns from %0d",
             u_dut.ram_we ? "written" : "read",
             frame_columns,
             frame_first
             ));
      end
    end
    if (u_dut.start && |(u_dut.eligible & u_dut.ready) && |(u_dut.eligible & ~u_dut.ready)) begin
      open_choices++;
    end
    if (!held) return;
    if (found !== 1'b1) begin
      wait_cycles++;
      waits++;
      if (wait_cycles > longest_wait) longest_wait = wait_cycles;
      if (wait_cycles == WaitLimit + 1) begin
        fail($sformatf("column %0d waited more than %0d clocks for its context", held_col, WaitLimit
             ));
      end
      return;
    end
    wait_cycles = 0;
    if (open_column[held_col]) begin
      data_checks++;
      if (current !== value[held_col]) begin
        fail($sformatf("column %0d returned a context other than the one it stored", held_col));
      end
    end
  endtask

  // Runs on the falling edge: the previous clock's step is taken into the
  // model, then the next step is offered and fires once its context is found.
  task automatic drive();
    account();
    fire = 1'b0;
    if (reset_left != 0) begin
      reset_left--;
      rst_n = reset_left == 0;
      held  = 1'b0;
      if (rst_n) begin
        clear_model();
        index     = 0;
        gap       = 0;
        small_run = 1'b1;
      end
    end else if ($urandom() % ResetOdds == 0) begin
      if (u_dut.run_open) segment_resets++;
      reset_left = $urandom_range(3, 1);
      rst_n      = 1'b0;
      held       = 1'b0;
      resets++;
    end else if (gap != 0) begin
      gap--;
      held = 1'b0;
    end else begin
      held = 1'b1;
    end
    first_col     = frame_first;
    last_col      = frame_last;
    held_col      = steps[index].col;
    segment_start = steps[index].segment_start;
    segment_end   = steps[index].segment_end;
    slice_end     = steps[index].slice_end;
    frame_end     = steps[index].frame_end;
    updated       = random_context();
    #1;
    check_outputs();
    fire  = rst_n && held && found === 1'b1 && chance(80);
    fired = fire;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("START sch_mux_context_tb: WIDTH %0d, short segments %0d, seed %0d", WIDTH, SHORT,
             seed);

    rst_n       = 1'b0;
    held        = 1'b0;
    fire        = 1'b0;
    fired       = 1'b0;
    reset_left  = 3;
    small_run   = 1'b1;
    wait_cycles = 0;
    clear_model();
    plan_frame();
    index = 0;
    gap   = 0;

    while (frames_done < FRAMES) begin
      @(negedge clk);
      drive();
    end

    $display("frames %0d, resets %0d (%0d inside a segment), data checks %0d", frames_done, resets,
             segment_resets, data_checks);
    $display("SRAM words %0d written, %0d read, %0d quiet frames checked", words_written,
             words_read, quiet_frames);
    $display("%0d cycles waiting for a context, longest wait %0d clocks", waits, longest_wait);
    $display("%0d jobs with both an empty and a loaded bank to choose from", open_choices);
    if (data_checks == 0 || words_written == 0 || words_read == 0 || quiet_frames == 0 ||
        resets == 0) begin
      fail("stimulus too weak");
    end
    if (SHORT != 0 && open_choices == 0) fail("no job chose between an empty and a loaded bank");
    if (errors == 0) begin
      $display("PASS sch_mux_context_tb: %0d frames, %0d data checks", frames_done, data_checks);
    end else begin
      $display("FAIL sch_mux_context_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
