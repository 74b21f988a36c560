// =============================================================================
// sch_dec_out_tb.sv : raster output testbench with reference image
// =============================================================================

module sch_dec_out_tb #(
    parameter int FRAME_W       = 64,
    parameter int FRAME_H       = 8,
    parameter bit DEPTH10       = 1'b1,
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter bit THROUGHPUT    = 1'b0,
    parameter bit MID_RESET     = 1'b0,
    parameter int FRAMES        = 3
);

  import sch_pkg::*;

  localparam int N = (DEPTH10 && SCH_HAS_10BIT) ? 10 : 8;
  localparam int BlockCols = FRAME_W / 8;
  localparam int BlockRows = FRAME_H / 2;
  localparam int FrameBlocks = BlockCols * BlockRows;
  localparam int FrameBeats = FRAME_W * FRAME_H / 4;
  localparam int ErrorLimit = 10;
  localparam int CycleLimit = 20 * FrameBeats * (FRAMES + 1) + 10000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  sch_pix_if pix (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if cfg ();
  sch_ctl_if ctl ();
  sch_axis_if axis (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sch_dec_out #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .pix   (pix.dst),
      .cfg   (cfg.dst),
      .ctl   (ctl.dout),
      .m_axis(axis.src)
  );

  initial begin
    cfg.fmt         = '0;
    cfg.fmt.frame_w = DimW'(FRAME_W);
    cfg.fmt.frame_h = DimW'(FRAME_H);
    cfg.fmt.depth10 = DEPTH10;
    cfg.win         = '0;
    cfg.qpt         = '0;
    cfg.lambda      = '0;
  end

  // ===========================================================================
  // Watchdog and errors
  // ===========================================================================

  int unsigned cycle = 0;
  int unsigned errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= CycleLimit) begin
      $display("FAIL sch_dec_out_tb: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_dec_out_tb: cycle %0d: %s", cycle, message);
    $error("%s", message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "too many errors");
    end
  endtask

  // ===========================================================================
  // Reference frame
  // ===========================================================================

  int y_plane [];
  int co_plane[];
  int cg_plane[];

  function automatic int clamp_pixel(int value);
    if (value < 0) return 0;
    if (value > (1 << N) - 1) return (1 << N) - 1;
    return value;
  endfunction

  function automatic int random_sample(int comp);
    int top;
    top = (1 << N) - 1;
    case ($urandom_range(
        9
    ))
      0: return comp == 0 ? 0 : -top;
      1: return top;
      default: return comp == 0 ? $urandom_range(top) : $urandom_range(2 * top) - top;
    endcase
  endfunction

  function automatic void new_frame();
    y_plane  = new[FRAME_W * FRAME_H];
    co_plane = new[FRAME_W * FRAME_H];
    cg_plane = new[FRAME_W * FRAME_H];
    for (int i = 0; i < FRAME_W * FRAME_H; i++) begin
      y_plane[i]  = random_sample(0);
      co_plane[i] = random_sample(1);
      cg_plane[i] = random_sample(2);
    end
  endfunction

  function automatic logic [29:0] expected_rgb(int index);
    int t;
    int r;
    int g;
    int b;
    t = y_plane[index] - (cg_plane[index] >>> 1);
    g = clamp_pixel(cg_plane[index] + t);
    b = t - (co_plane[index] >>> 1);
    r = clamp_pixel(b + co_plane[index]);
    b = clamp_pixel(b);
    return {10'(b), 10'(g), 10'(r)};
  endfunction

  function automatic sch_blk_t block_pixels(int block);
    sch_blk_t pixels;
    int       row;
    int       col;
    row = block / BlockCols;
    col = block % BlockCols;
    for (int i = 0; i < 16; i++) begin
      int index;
      index        = (2 * row + i / 8) * FRAME_W + 8 * col + i % 8;
      pixels[i].y  = YW'(y_plane[index]);
      pixels[i].co = CW'(co_plane[index]);
      pixels[i].cg = CW'(cg_plane[index]);
    end
    return pixels;
  endfunction

  // ===========================================================================
  // Monitor
  // ===========================================================================

  int unsigned blocks_sent;
  int unsigned beats_seen;
  int unsigned frames_checked;
  int unsigned first_cycle;
  int unsigned last_cycle;
  int unsigned row_cycle;
  int unsigned empty_cycles;
  int unsigned held_blocks;
  logic        was_reset = 1'b0;

  task automatic check_beat();
    int line;
    int x;
    line = 4 * beats_seen / FRAME_W;
    x    = 4 * beats_seen % FRAME_W;
    if (axis.tuser[TuserSof] !== (beats_seen == 0)
        || axis.tuser[TuserEol] !== (x + 4 == FRAME_W)) begin
      fail($sformatf("beat %0d flags %b", beats_seen, axis.tuser));
    end
    for (int p = 0; p < 4; p++) begin
      if (axis.tdata[30*p+:30] !== expected_rgb(line * FRAME_W + x + p)) begin
        fail($sformatf(
             "pixel %0d,%0d is %h, expected %h",
             x + p,
             line,
             axis.tdata[30*p+:30],
             expected_rgb(
                 line * FRAME_W + x + p
             )
             ));
      end
    end
    if (ctl.dec_frame_done !== (beats_seen == FrameBeats - 1)) begin
      fail($sformatf("frame done %b on beat %0d", ctl.dec_frame_done, beats_seen));
    end
  endtask

  // The first beat may leave only once the first block row is in.
  task automatic check_first_beat(input int unsigned blocks_before);
    if (blocks_before < BlockCols) begin
      fail($sformatf("first beat after %0d of %0d blocks of row 0", blocks_before, BlockCols));
    end
  endtask

  // From the first beat to the last, one beat every clock, and no block held.
  task automatic check_rate();
    int unsigned cycles;
    cycles = last_cycle - first_cycle + 1;
    $display("INFO sch_dec_out_tb: %0d beats in %0d cycles, first %0d cycles after row 0",
             FrameBeats, cycles, int'(first_cycle) - int'(row_cycle));
    $display("INFO sch_dec_out_tb: %0d empty cycles, %0d cycles with a block held", empty_cycles,
             held_blocks);
    if (cycles != FrameBeats) begin
      fail($sformatf("%0d cycles for %0d beats", cycles, FrameBeats));
    end
    if (held_blocks != 0) begin
      fail($sformatf("%0d cycles with a block offered and not taken", held_blocks));
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned seed;
  int unsigned valid_percent;
  int unsigned ready_percent;
  int unsigned reset_at;
  bit          reset_done;
  int unsigned reset_left;
  int unsigned offer_cycle;

  task automatic new_phase();
    if (THROUGHPUT) begin
      valid_percent = 100;
      ready_percent = 100;
      return;
    end
    case ($urandom_range(
        4
    ))
      0: begin
        valid_percent = 100;
        ready_percent = 100;
      end
      1: begin
        valid_percent = 30;
        ready_percent = 100;
      end
      2: begin
        valid_percent = 100;
        ready_percent = 20;
      end
      3: begin
        valid_percent = 15;
        ready_percent = 100;
      end
      default: begin
        valid_percent = 60;
        ready_percent = 60;
      end
    endcase
  endtask

  task automatic restart_frame();
    blocks_sent  = 0;
    beats_seen   = 0;
    empty_cycles = 0;
    held_blocks  = 0;
    offer_cycle  = 0;
  endtask

  // Blocks come at most one per four clocks in the rate tests, as from
  // reconstruction, and as the random phase allows otherwise.
  function automatic bit offer_block();
    if (blocks_sent >= FrameBlocks) return 1'b0;
    if (THROUGHPUT) return cycle >= offer_cycle;
    return $urandom_range(99) < valid_percent;
  endfunction

  initial begin
    logic taken;
    logic beat;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("START sch_dec_out_tb: %0dx%0d depth %0d seed %0d", FRAME_W, FRAME_H, N, seed);

    rst_n       = 1'b0;
    pix.valid   = 1'b0;
    pix.tag     = '0;
    pix.pix     = '0;
    axis.tready = 1'b0;
    reset_done  = 1'b0;
    reset_left  = 0;
    reset_at    = $urandom_range(FrameBeats - 1, FrameBeats / 4);
    new_frame();
    restart_frame();
    new_phase();
    repeat (3) @(negedge clk);
    rst_n       = 1'b1;

    // offer a block in the first cycle out of reset
    pix.valid   = 1'b1;
    pix.pix     = block_pixels(0);
    axis.tready = 1'b1;

    while (frames_checked < FRAMES) begin
      @(posedge clk);
      taken = pix.valid && pix.ready;
      beat  = axis.tvalid && axis.tready;
      if (was_reset && !rst_n && (pix.ready !== 1'b0 || axis.tvalid !== 1'b0)) begin
        fail("valid or ready high in reset");
      end
      was_reset = !rst_n;
      if (rst_n) begin
        if (beat) begin
          if (beats_seen == 0) begin
            first_cycle = cycle;
            check_first_beat(blocks_sent);
          end
          last_cycle = cycle;
          check_beat();
          beats_seen++;
        end
        if (taken) begin
          blocks_sent++;
          offer_cycle = cycle + 4;
          if (blocks_sent == BlockCols) row_cycle = cycle;
        end
        if (pix.valid && !pix.ready) held_blocks++;
        if (beats_seen != 0 && beats_seen < FrameBeats && !axis.tvalid) empty_cycles++;
        if (beats_seen == FrameBeats) begin
          if (THROUGHPUT) check_rate();
          frames_checked++;
          new_frame();
          restart_frame();
          taken = 1'b0;
        end
      end
      if (cycle % 300 == 0) new_phase();

      @(negedge clk);
      if (reset_left != 0) begin
        reset_left--;
        if (reset_left == 0) begin
          rst_n     = 1'b1;
          pix.valid = 1'b0;
          new_frame();
          restart_frame();
        end
      end else if (MID_RESET && !reset_done && frames_checked == 1 && beats_seen == reset_at) begin
        $display("INFO sch_dec_out_tb: reset at beat %0d of frame 1", beats_seen);
        rst_n      = 1'b0;
        reset_left = 2;
        reset_done = 1'b1;
      end
      if (!rst_n) begin
        pix.valid   = 1'b0;
        axis.tready = 1'b0;
      end else begin
        if (!pix.valid || taken) begin
          pix.valid = offer_block();
          if (pix.valid) begin
            pix.pix            = block_pixels(blocks_sent);
            pix.tag            = '0;
            pix.tag.frame_last = blocks_sent == FrameBlocks - 1;
          end
        end
        axis.tready = $urandom_range(99) < ready_percent;
      end
    end

    if (MID_RESET && !reset_done) fail("the reset in mid-frame did not happen");
    if (errors == 0) begin
      $display("PASS sch_dec_out_tb: %0d frames of %0d beats", frames_checked, FrameBeats);
    end else begin
      $display("FAIL sch_dec_out_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
