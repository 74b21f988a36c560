// =============================================================================
// sch_fm_agent_wr_tb.sv : agent write path frame end against responses
// =============================================================================

module sch_fm_agent_wr_tb
  import sch_pkg::*;
#(
    parameter int FRAMES = 400
);

  localparam int DoneLimit = 4;
  localparam int ErrorLimit = 10;
  localparam int CycleLimit = 400 * FRAMES + 10000;

  logic clk;
  logic rst_n;

  sch_wr_if wr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic                 head_valid;
  logic                 head_data;
  logic [SliceRowW-1:0] head_row;
  logic                 head_taken;
  logic                 row_end_valid;
  logic [SliceRowW-1:0] row_end_row;
  logic [          7:0] row_end_seq;
  logic [          7:0] done_count;
  logic                 frame_done;
  logic                 wr_error;

  sch_fm_agent_wr u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr           (wr),
      .axi          (axi),
      .base_beats   (28'd0),
      .slice_beats  (BeatOffW'(256)),
      .head_valid   (head_valid),
      .head_data    (head_data),
      .head_row     (head_row),
      .head_hold    (1'b0),
      .head_taken   (head_taken),
      .row_end_valid(row_end_valid),
      .row_end_row  (row_end_row),
      .row_end_seq  (row_end_seq),
      .done_count   (done_count),
      .frame_done   (frame_done),
      .wr_error     (wr_error)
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
      $display("FAIL sch_fm_agent_wr_tb: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  int unsigned errors = 0;

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_fm_agent_wr_tb: cycle %0d: %s", cycle, message);
    $error("%s", message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "too many errors");
    end
  endtask

  function automatic bit chance(input int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  // ===========================================================================
  // Frame plan
  // ===========================================================================

  // Bursts of at most four beats start on a multiple of four beats, so none
  // crosses a 4 KB page and every data or zero command is one burst.
  typedef struct {
    sch_wr_cmd_e          kind;
    logic [SliceRowW-1:0] row;
    logic [BeatOffW-1:0]  beat;
    logic [BurstLenW-1:0] len;
    int                   gap;
  } command_t;

  command_t commands        [$];
  int       beats_left      [$];
  int       frame_bursts;
  int       direct_ends = 0;

  // The mux sends the row mark between the last burst and the frame mark.
  // Some frames leave it out, so that the frame mark directly follows a burst
  // whose response is still to come.
  task automatic plan_frame();
    command_t command;
    int       count;

    commands.delete();
    frame_bursts = 0;
    count = $urandom_range(4, 1);
    for (int index = 0; index < count; index++) begin
      command.kind = chance(25) ? WrZero : WrData;
      command.row  = SliceRowW'(index / 2);
      command.beat = BeatOffW'(4 * $urandom_range(15));
      command.len  = BurstLenW'($urandom_range(3));
      command.gap  = (index == count - 1 && chance(60)) ? $urandom_range(30, 10) : 0;
      commands.push_back(command);
      frame_bursts++;
      if (command.kind == WrData) beats_left.push_back(command.len + 1);
    end
    command.gap  = 0;
    command.beat = '0;
    command.len  = '0;
    if (chance(50)) begin
      command.kind = WrRowEnd;
      commands.push_back(command);
    end else begin
      direct_ends++;
    end
    command.kind = WrFrameEnd;
    commands.push_back(command);
  endtask

  // ===========================================================================
  // Memory and frame end model
  // ===========================================================================

  int          aw_count;
  int          w_bursts;
  int          b_count;
  int          b_one_back;
  int          b_two_back;
  int          b_wait           [$];
  bit          end_sent;
  int          ready_cycles;
  int          frames_done = 0;
  int unsigned early_checks = 0;

  task automatic clear_model();
    aw_count = 0;
    w_bursts = 0;
    b_count = 0;
    b_one_back = 0;
    b_two_back = 0;
    b_wait.delete();
    end_sent     = 1'b0;
    ready_cycles = 0;
  endtask

  // A response leaves one to twelve clocks after the last beat of its burst,
  // in order. The frame end may pulse only once every burst of the frame has
  // its response, two clocks after the last one at the earliest.
  task automatic check_frame_done();
    bit allowed;
    allowed = end_sent && b_two_back == frame_bursts;
    if (end_sent && b_two_back < frame_bursts) early_checks++;
    if (frame_done === 1'b1) begin
      if (!allowed) begin
        fail($sformatf("frame end with %0d of %0d responses", b_two_back, frame_bursts));
      end
      frames_done++;
      clear_model();
      plan_frame();
    end else if (allowed) begin
      ready_cycles++;
      if (ready_cycles > DoneLimit) begin
        fail("frame end missing after the last response");
        ready_cycles = 0;
      end
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned seed;
  int          gap;
  int          reset_left;
  bit          cmd_taken = 1'b0;
  bit          w_taken = 1'b0;
  bit          b_taken = 1'b0;

  // Runs on the falling edge. A valid drops after the rising edge that took it.
  task automatic drive();
    bit aw_taken;
    bit wlast_taken;

    // responses taken up to one and two rising edges ago
    b_two_back = b_one_back;
    b_one_back = b_count;

    if (cmd_taken) wr.cmd_valid = 1'b0;
    if (w_taken) wr.w_valid = 1'b0;
    if (b_taken) axi.bvalid = 1'b0;

    if (reset_left != 0) begin
      reset_left--;
      rst_n = reset_left == 0;
    end

    // commands, with the gap before a command counted from the one before
    if (wr.cmd_valid !== 1'b1 && commands.size() != 0) begin
      if (gap < commands[0].gap) begin
        gap++;
      end else begin
        wr.cmd_valid = 1'b1;
        wr.cmd_type  = commands[0].kind;
        wr.cmd_slice = '0;
        wr.cmd_row   = commands[0].row;
        wr.cmd_beat  = commands[0].beat;
        wr.cmd_len   = commands[0].len;
      end
    end

    // data beats
    if (wr.w_valid !== 1'b1 && beats_left.size() != 0 && chance(80)) begin
      wr.w_valid = 1'b1;
      wr.w_data  = {4{$urandom()}};
      wr.w_strb  = '1;
      wr.w_last  = beats_left[0] == 1;
    end

    // memory
    axi.awready = chance(85);
    axi.wready  = chance(85);
    if (axi.bvalid !== 1'b1 && b_wait.size() != 0 && b_wait[0] <= 0) begin
      axi.bvalid = 1'b1;
      axi.bid    = '0;
      axi.bresp  = 2'b00;
    end

    #1;
    cmd_taken   = rst_n && wr.cmd_valid && wr.cmd_ready;
    w_taken     = rst_n && wr.w_valid && wr.w_ready;
    aw_taken    = rst_n && axi.awvalid && axi.awready;
    wlast_taken = rst_n && axi.wvalid && axi.wready && axi.wlast;
    b_taken     = rst_n && axi.bvalid && axi.bready;

    // Everything below is what the coming rising edge takes.
    check_frame_done();
    if (aw_taken) aw_count++;
    if (wlast_taken) begin
      w_bursts++;
      b_wait.push_back($urandom_range(12, 1));
    end
    foreach (b_wait[i]) b_wait[i]--;
    if (b_taken) begin
      b_count++;
      void'(b_wait.pop_front());
    end
    if (cmd_taken) begin
      if (commands[0].kind == WrFrameEnd) end_sent = 1'b1;
      void'(commands.pop_front());
      gap = 0;
    end
    if (w_taken) begin
      beats_left[0]--;
      if (beats_left[0] == 0) void'(beats_left.pop_front());
    end
    if (aw_count > frame_bursts) fail("more bursts than commands in the frame");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("START sch_fm_agent_wr_tb: seed %0d", seed);

    rst_n        = 1'b0;
    wr.cmd_valid = 1'b0;
    wr.w_valid   = 1'b0;
    axi.bvalid   = 1'b0;
    axi.awready  = 1'b0;
    axi.wready   = 1'b0;
    axi.arready  = 1'b0;
    axi.rvalid   = 1'b0;
    reset_left   = 3;
    gap          = 0;
    clear_model();
    plan_frame();

    while (frames_done < FRAMES) begin
      @(negedge clk);
      drive();
    end

    $display("frames %0d, %0d with the frame mark right after a burst", frames_done, direct_ends);
    $display("%0d clocks with the frame mark taken and a response outstanding", early_checks);
    if (direct_ends == 0 || early_checks == 0) fail("stimulus too weak");
    if (wr_error !== 1'b0) fail("write error raised on OKAY responses");
    if (errors == 0) begin
      $display("PASS sch_fm_agent_wr_tb: %0d frames", frames_done);
    end else begin
      $display("FAIL sch_fm_agent_wr_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
