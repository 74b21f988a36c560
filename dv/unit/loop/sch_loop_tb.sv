// =============================================================================
// sch_loop_tb.sv : DPCM loop and decision testbench against the model
// =============================================================================

module sch_loop_tb
  import sch_pkg::*;
  import sch_pred_pkg::*;
  import sch_loop_tb_pkg::*;
#(
    parameter bit                  SCH_HAS_10BIT = 1'b1,
    parameter bit                  SCH_HAS_BP    = 1'b1,
    parameter logic [NumModes-1:0] CAND_PRESENT  = 5'b11111,
    parameter int                  SCENARIO      = 0,
    parameter int                  FRAMES        = 6
);

  localparam int Others = 4;
  localparam int ErrorLimit = 10;
  localparam int StallLimit = 3000;
  localparam int ResetPercent = 30;
  localparam int RateSkip = 16;

  // candidate ports in the order xform, bp, mid, two
  localparam int OtherMode[Others] = '{int'(ModeXform), int'(ModeBp), int'(ModeMid), int'(ModeTwo)};

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  sch_nbr_if nbr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cand_if cand[Others] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_loop_if loop (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if cfg ();
  sch_code_if code (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_rec_if rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_fb_if fb (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sch_ev_dpcm #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT)
  ) u_dpcm (
      .clk  (clk),
      .rst_n(rst_n),
      .nbr  (nbr),
      .cfg  (cfg),
      .loop (loop)
  );

  sch_decide #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT),
      .SCH_HAS_BP   (SCH_HAS_BP),
      .CAND_PRESENT (CAND_PRESENT)
  ) u_decide (
      .clk  (clk),
      .rst_n(rst_n),
      .xform(cand[0]),
      .bp   (cand[1]),
      .mid  (cand[2]),
      .two  (cand[3]),
      .loop (loop),
      .cfg  (cfg),
      .code (code),
      .rec  (rec),
      .fb   (fb)
  );

  // ===========================================================================
  // Frame data
  // ===========================================================================

  typedef struct packed {
    sch_tag_t                       tag;
    sch_blk_t                       pix;
    logic [QpW-1:0]                 qp;
    logic [2:0]                     pred;
    logic                           above_valid;
    sch_ycc_t [1:0][NbrWinCols-1:0] above;
    sch_kctx_t                      k;
    logic [NumModes-1:0]            offered;
    logic [NumModes-1:0][CostW-1:0] cost;
    logic [NumModes-1:0][DistW-1:0] distortion;
    sch_code_t [NumModes-1:0]       code;
    sch_blk_t [NumModes-1:0]        recon;
    sch_mode_e                      mode;
    logic [QpW-1:0]                 block_qp;
    logic [QpW-1:0]                 qp_ahead;
    sch_kctx_t                      k_left;
    logic                           budget_limited;
  } block_t;

  block_t blocks        [];
  int     block_count;
  bit     frame_depth10;

  function automatic sch_ycc_t unpack_ycc(int value);
    return sch_ycc_t'(value);
  endfunction

  task automatic load_frame(int frame);
    int depth10, bpp, qp_init, budget, reserve_f, reserve_t, spr;
    block_count = loop_frame(frame, SCENARIO, SCH_HAS_10BIT, SCH_HAS_BP, int'(CAND_PRESENT));
    if (block_count <= 0) begin
      $display("FAIL sch_loop_tb: the model encoded no blocks for frame %0d", frame);
      $fatal(1, "no frame");
    end
    loop_config(depth10, bpp, qp_init, budget, reserve_f, reserve_t, spr);
    frame_depth10     = depth10 != 0;
    cfg.fmt           = '0;
    cfg.fmt.depth10   = frame_depth10;
    cfg.fmt.bpp       = 4'(bpp);
    cfg.fmt.qp_init   = QpW'(qp_init);
    cfg.fmt.budget    = BudgetW'(budget);
    cfg.fmt.reserve_f = 8'(reserve_f);
    cfg.fmt.reserve_t = 10'(reserve_t);
    cfg.fmt.spr       = SliceColW'(spr);
    cfg.win           = '0;
    for (int entry = 0; entry < LambdaEntries; entry++) begin
      cfg.lambda[entry] = LambdaW'(loop_lambda(entry));
    end
    for (int entry = 0; entry < QpTableEntries; entry++) begin
      int qp, th;
      loop_qp_entry(entry, qp, th);
      cfg.qpt[entry].qp = QpW'(qp);
      cfg.qpt[entry].th = ThW'(th);
    end

    blocks = new[block_count];
    for (int index = 0; index < block_count; index++) begin
      block_t item;
      int qp, pred, above_valid, mode, block_qp, qp_ahead, limited;
      item.tag = loop_block_tag(index, block_count);

      loop_block(index, qp, pred, above_valid, mode, block_qp, qp_ahead, limited);
      item.qp             = QpW'(qp);
      item.pred           = 3'(pred);
      item.above_valid    = above_valid != 0;
      item.mode           = sch_mode_e'(mode);
      item.block_qp       = QpW'(block_qp);
      item.qp_ahead       = QpW'(qp_ahead);
      item.budget_limited = limited != 0;
      for (int pixel = 0; pixel < BlockPixels; pixel++) begin
        item.pix[pixel] = unpack_ycc(loop_source(index, pixel));
      end
      for (int line = 0; line < 2; line++) begin
        for (int column = 0; column < NbrWinCols; column++) begin
          int value;
          // columns outside the slice carry noise the evaluator must not use
          if (loop_above(index, line, column, value)) begin
            item.above[line][column] = unpack_ycc(value);
          end else begin
            item.above[line][column] = sch_ycc_t'($urandom());
          end
        end
      end
      for (int comp = 0; comp < 3; comp++) begin
        for (int group = 0; group < 4; group++) begin
          item.k[comp][group]      = KW'(loop_k_in(index, comp, group));
          item.k_left[comp][group] = KW'(loop_k_left(index, comp, group));
        end
      end
      for (int mode_index = 0; mode_index < NumModes; mode_index++) begin
        int offered, cost, header_bits, param, two_flag, map;
        longint distortion;
        sch_code_t code_value;
        loop_cand(index, mode_index, offered, cost, distortion, header_bits, param, two_flag, map);
        item.offered[mode_index]    = offered != 0;
        item.cost[mode_index]       = CostW'(cost);
        item.distortion[mode_index] = DistW'(distortion);
        code_value                  = '0;
        code_value.mode             = sch_mode_e'(mode_index);
        code_value.hdr_len          = HdrLenW'(header_bits);
        if (mode_index == int'(ModeTwo)) begin
          code_value.two = two_flag != 0;
          code_value.map = 16'(map);
        end
        if (mode_index == int'(ModeDpcm)) begin
          code_value.pred = 3'(param);
        end
        if (mode_index == int'(ModeBp)) begin
          code_value.offset = 5'(param + 16);
        end
        for (int comp = 0; comp < 3; comp++) begin
          for (int pixel = 0; pixel < BlockPixels; pixel++) begin
            code_value.comp[comp].val[pixel] =
                ValW'(loop_cand_value(index, mode_index, comp, pixel));
          end
          for (int group = 0; group < 4; group++) begin
            code_value.comp[comp].k[group] = item.k[comp][group];
            code_value.comp[comp].len[group] =
                GroupLenW'(loop_cand_group(index, mode_index, comp, group));
          end
        end
        item.code[mode_index] = code_value;
        for (int pixel = 0; pixel < BlockPixels; pixel++) begin
          item.recon[mode_index][pixel] = unpack_ycc(loop_cand_recon(index, mode_index, pixel));
        end
      end
      blocks[index] = item;
    end
  endtask

  // ===========================================================================
  // Watchdog and counters
  // ===========================================================================

  int unsigned cycle = 0;
  int unsigned last_progress = 0;
  int unsigned errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress >= StallLimit) begin
      $display("FAIL sch_loop_tb: watchdog at cycle %0d, last output at %0d", cycle, last_progress);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_loop_tb: cycle %0d: %s", cycle, message);
    $error("%s", message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "too many errors");
    end
  endtask

  function automatic bit chance(input int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  function automatic int unsigned pick(input int unsigned low, input int unsigned high);
    return low + $urandom() % (high - low + 1);
  endfunction

  // ===========================================================================
  // Traffic modes
  // ===========================================================================

  // full_rate: no gaps, candidates at the latest time of their contract and a
  // coder that is always ready, for the four-clock check
  bit          full_rate;
  int unsigned code_stall_percent;
  int unsigned nbr_gap_percent;

  // ===========================================================================
  // Drivers
  // ===========================================================================

  int unsigned take_cycle         [];
  int          taken;
  int          next_nbr;
  int unsigned last_cand_cycle    [];
  int          cand_sent          [Others];
  int          cand_retired       [Others];

  logic        nbr_valid;
  block_t      nbr_item;
  logic        cand_valid         [Others];
  logic        cand_ready         [Others];
  block_t      cand_item          [Others];
  block_t      held_item          [Others];
  logic        code_ready;

  assign nbr.valid       = nbr_valid;
  assign nbr.tag         = nbr_item.tag;
  assign nbr.pix         = nbr_item.pix;
  assign nbr.two         = 1'b0;
  assign nbr.qp          = nbr_item.qp;
  assign nbr.above_valid = nbr_item.above_valid;
  assign nbr.above       = nbr_item.above;
  assign nbr.pred        = nbr_item.pred;
  assign nbr.k           = nbr_item.k;

  for (genvar port = 0; port < Others; port++) begin : g_cand
    assign cand[port].valid      = cand_valid[port];
    assign cand[port].tag        = cand_item[port].tag;
    assign cand[port].qp         = cand_item[port].qp;
    assign cand[port].offered    = cand_item[port].offered[OtherMode[port]];
    assign cand[port].distortion = cand_item[port].distortion[OtherMode[port]];
    assign cand[port].cost       = cand_item[port].cost[OtherMode[port]];
    assign cand[port].code       = held_item[port].code[OtherMode[port]];
    assign cand[port].recon      = held_item[port].recon[OtherMode[port]];
    assign cand_ready[port]      = cand[port].ready;
  end

  assign code.ready = code_ready;

  // The drivers are clocked blocks that run while a frame is active.
  bit active;

  always @(posedge clk) begin
    if (!active) begin
      nbr_valid <= 1'b0;
    end else begin
      bit free;
      free = !nbr_valid || nbr.ready;
      if (nbr_valid && nbr.ready) begin
        take_cycle[taken] = cycle;
        taken = taken + 1;
      end
      if (free) begin
        if (next_nbr < block_count && (full_rate || !chance(nbr_gap_percent))) begin
          nbr_item  <= blocks[next_nbr];
          nbr_valid <= 1'b1;
          next_nbr = next_nbr + 1;
        end else begin
          nbr_valid <= 1'b0;
        end
      end
    end
  end

  // Each candidate leaves between 1 and 12 clocks after its block was taken,
  // as the evaluators promise.
  for (genvar port = 0; port < Others; port++) begin : g_cand_drive
    int unsigned due;
    bit          due_set;

    always @(posedge clk) begin
      if (!active) begin
        cand_valid[port] <= 1'b0;
        due_set = 1'b0;
      end else begin
        bit free;
        // Stands in for the evaluator's hold: code and reconstruction of the
        // oldest candidate taken and not yet retired, from the next clock on.
        if (cand[port].retire) begin
          if (cand_retired[port] >= cand_sent[port]) begin
            $display("FAIL sch_loop_tb: port %0d retired with nothing taken", port);
            $fatal(1, "retire without a candidate");
          end
          cand_retired[port] = cand_retired[port] + 1;
        end
        free = !cand_valid[port] || cand_ready[port];
        if (cand_valid[port] && cand_ready[port]) begin
          if (cycle > last_cand_cycle[cand_sent[port]]) begin
            last_cand_cycle[cand_sent[port]] = cycle;
          end
          cand_sent[port] = cand_sent[port] + 1;
          due_set = 1'b0;
        end
        if (free) begin
          cand_valid[port] <= 1'b0;
          if (cand_sent[port] < taken && !due_set) begin
            due = take_cycle[cand_sent[port]] + (full_rate ? 11 : pick(0, 11));
            due_set = 1'b1;
          end
          if (due_set && cycle >= due) begin
            cand_item[port]  <= blocks[cand_sent[port]];
            cand_valid[port] <= 1'b1;
          end
        end
        if (cand_retired[port] < cand_sent[port]) begin
          held_item[port] <= blocks[cand_retired[port]];
        end
      end
    end
  end

  always @(posedge clk) begin
    code_ready <= active && (full_rate || !chance(code_stall_percent));
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  int          code_seen;
  int          rec_seen;
  int          fb_seen;
  int unsigned fb_cycle           [];
  int unsigned mode_count         [NumModes];
  int unsigned outcome_count      [2       ] [2];
  int unsigned limited_count;
  int unsigned predictor_count    [8       ];
  int unsigned predictor_offered  [8       ];
  int unsigned dpcm_checked;
  int unsigned blocks_checked;
  int unsigned rate_checked;
  int unsigned latency_checked;
  int unsigned worst_latency;
  int unsigned resets;
  bit          all_midpoint_frame;

  function automatic logic [QpW-1:0] expected_qp(int index);
    return blocks[index].block_qp;
  endfunction

  always @(posedge clk) begin
    if (rst_n && code.valid && code.ready && code_seen < block_count) begin
      block_t item;
      sch_code_t expected_code;
      item = blocks[code_seen];
      expected_code = item.code[item.mode];
      if (code.tag != item.tag) begin
        fail($sformatf(
             "block %0d: code tag n %0d of slice %0d, expected n %0d of slice %0d",
             code_seen,
             code.tag.n,
             code.tag.slice,
             item.tag.n,
             item.tag.slice
             ));
      end else if (code.code.mode != item.mode) begin
        fail($sformatf(
             "block %0d (slice %0d n %0d): mode %0d, expected %0d",
             code_seen,
             item.tag.slice,
             item.tag.n,
             code.code.mode,
             item.mode
             ));
      end else if (code.code != expected_code) begin
        fail($sformatf(
             "block %0d (slice %0d n %0d): code of mode %0d differs",
             code_seen,
             item.tag.slice,
             item.tag.n,
             item.mode
             ));
      end else if (code.cost != item.cost[item.mode]) begin
        fail($sformatf(
             "block %0d: cost %0d, expected %0d", code_seen, code.cost, item.cost[item.mode]));
      end else if (code.qp != item.block_qp) begin
        fail($sformatf("block %0d: block QP %0d, expected %0d", code_seen, code.qp, item.block_qp));
      end
      code_seen <= code_seen + 1;
      last_progress <= cycle;
    end
  end

  always @(posedge clk) begin
    if (rst_n && rec.valid && rec_seen < block_count) begin
      block_t item;
      item = blocks[rec_seen];
      if (rec.tag != item.tag || rec.mode != item.mode || rec.qp != item.block_qp) begin
        fail($sformatf(
             "block %0d: rec mode %0d QP %0d, expected mode %0d QP %0d",
             rec_seen,
             rec.mode,
             rec.qp,
             item.mode,
             item.block_qp
             ));
      end else if (rec.pix != item.recon[item.mode]) begin
        fail($sformatf(
             "block %0d (slice %0d n %0d): reconstruction of mode %0d differs",
             rec_seen,
             item.tag.slice,
             item.tag.n,
             item.mode
             ));
      end
      rec_seen <= rec_seen + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && fb.valid && fb_seen < block_count) begin
      block_t item;
      item = blocks[fb_seen];
      if (fb.tag != item.tag) begin
        fail($sformatf("block %0d: feedback tag differs", fb_seen));
      end else if (fb.pix != item.recon[item.mode]) begin
        fail($sformatf("block %0d: feedback pixels differ", fb_seen));
      end else if (fb.k != item.k_left) begin
        fail($sformatf(
             "block %0d (slice %0d n %0d mode %0d): k left %h, expected %h",
             fb_seen,
             item.tag.slice,
             item.tag.n,
             item.mode,
             fb.k,
             item.k_left
             ));
      end else if (fb.qp_ahead != item.qp_ahead) begin
        fail($sformatf(
             "block %0d (slice %0d n %0d): QP ahead %0d, expected %0d",
             fb_seen,
             item.tag.slice,
             item.tag.n,
             fb.qp_ahead,
             item.qp_ahead
             ));
      end
      fb_cycle[fb_seen] = cycle;
      // The pulse is due 12 clocks after the block's last candidate, or four
      // clocks after the block before when that one left later. It is seen
      // here one clock after it is registered.
      if (code_stall_percent == 0) begin
        int unsigned due;
        due = last_cand_cycle[fb_seen] + 13;
        if (fb_seen > 0 && fb_cycle[fb_seen-1] + 4 > due) begin
          due = fb_cycle[fb_seen-1] + 4;
        end else if (cycle - last_cand_cycle[fb_seen] - 1 > worst_latency) begin
          worst_latency = cycle - last_cand_cycle[fb_seen] - 1;
        end
        if (cycle > due) begin
          fail($sformatf("block %0d: feedback %0d clocks late", fb_seen, cycle - due));
        end
        latency_checked++;
      end
      fb_seen <= fb_seen + 1;
    end
  end

  // The DPCM result of every block, chosen or not, against the model's DPCM
  // candidate, which the model forms with the left neighbour it chose
  int dpcm_seen;

  always @(posedge clk) begin
    if (rst_n && loop.done && dpcm_seen < block_count) begin
      block_t item;
      item = blocks[dpcm_seen];
      if (loop.cost != item.cost[ModeDpcm] || loop.distortion != item.distortion[ModeDpcm]) begin
        fail($sformatf(
             "block %0d (slice %0d n %0d): DPCM cost %0d distortion %0d, expected %0d %0d",
             dpcm_seen,
             item.tag.slice,
             item.tag.n,
             loop.cost,
             loop.distortion,
             item.cost[ModeDpcm],
             item.distortion[ModeDpcm]
             ));
      end else if (loop.code != item.code[ModeDpcm] || loop.recon != item.recon[ModeDpcm]) begin
        fail($sformatf(
             "block %0d (slice %0d n %0d): DPCM code or reconstruction differs",
             dpcm_seen,
             item.tag.slice,
             item.tag.n
             ));
      end
      dpcm_checked++;
      dpcm_seen <= dpcm_seen + 1;
    end
  end

  // ===========================================================================
  // Frames
  // ===========================================================================

  task automatic count_outcomes();
    for (int index = 0; index < block_count; index++) begin
      mode_count[blocks[index].mode]++;
      predictor_offered[blocks[index].pred]++;
      if (blocks[index].mode == ModeDpcm) begin
        predictor_count[blocks[index].pred]++;
      end
      if (blocks[index].budget_limited) begin
        limited_count++;
      end
      if (index > 0 && !blocks[index].tag.seg_first) begin
        outcome_count[blocks[index-1].mode==ModeDpcm][blocks[index].mode==ModeDpcm]++;
      end
    end
  endtask

  task automatic check_rate();
    // every block after the first few leaves four clocks after the one before
    for (int index = RateSkip + 1; index < block_count; index++) begin
      if (fb_cycle[index] - fb_cycle[index-1] != 4) begin
        fail($sformatf(
             "block %0d: %0d clocks after the block before at full rate",
             index,
             fb_cycle[index] - fb_cycle[index-1]
             ));
        break;
      end
      rate_checked++;
    end
  endtask

  task automatic run_frame(int frame);
    int reset_after;
    load_frame(frame);
    take_cycle      = new[block_count];
    fb_cycle        = new[block_count];
    last_cand_cycle = new[block_count];
    taken           = 0;
    next_nbr        = 0;
    code_seen       = 0;
    rec_seen        = 0;
    dpcm_seen       = 0;
    fb_seen         = 0;
    for (int port = 0; port < Others; port++) begin
      cand_sent[port]    = 0;
      cand_retired[port] = 0;
    end

    full_rate = SCENARIO == ScenarioRate || (SCENARIO != ScenarioNoise && frame == 0);
    code_stall_percent = full_rate ? 0 : (chance(30) ? 0 : pick(10, 80));
    nbr_gap_percent = full_rate ? 0 : pick(0, 40);
    // the noise frames of the three rates run to their end
    reset_after = (!full_rate && !(SCENARIO == ScenarioNoise && frame < 3) &&
                   chance(ResetPercent)) ? pick(1, block_count) : -1;

    active = 1'b1;
    if (reset_after >= 0) begin
      while (fb_seen < reset_after) @(posedge clk);
      repeat (pick(0, 6)) @(posedge clk);
    end else begin
      while (code_seen < block_count || rec_seen < block_count || fb_seen < block_count) begin
        @(posedge clk);
      end
    end
    active = 1'b0;

    if (reset_after >= 0) begin
      // abandon the frame in mid-traffic
      rst_n <= 1'b0;
      repeat (pick(2, 5)) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      last_progress <= cycle;
      resets++;
      $display("sch_loop_tb: frame %0d reset at cycle %0d after %0d of %0d blocks", frame, cycle,
               fb_seen, block_count);
      return;
    end

    repeat (3) @(posedge clk);
    if (code.valid || rec.valid || fb.valid) begin
      fail($sformatf("frame %0d: output beyond the last block", frame));
    end
    blocks_checked += block_count;
    count_outcomes();
    if (full_rate) begin
      check_rate();
    end
    if (SCENARIO == ScenarioNoise) begin
      for (int index = 0; index < block_count; index++) begin
        if (blocks[index].mode != ModeMid) begin
          fail($sformatf(
               "noise frame %0d: block %0d coded in mode %0d", frame, index, blocks[index].mode));
          break;
        end
      end
    end
    $display("sch_loop_tb: frame %0d, %0d blocks in %0d slices per row checked%s", frame,
             block_count, cfg.fmt.spr, full_rate ? " at full rate" : "");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    loop_seed(int'(seed));
    $display("START sch_loop_tb: scenario %0d, %0d frames, seed %0d", SCENARIO, FRAMES, seed);

    rst_n          = 1'b0;
    nbr_valid      = 1'b0;
    code_ready     = 1'b0;
    blocks_checked = 0;
    for (int port = 0; port < Others; port++) begin
      cand_valid[port] = 1'b0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int frame = 0; frame < FRAMES; frame++) begin
      run_frame(frame);
    end

    // outcomes the scenario must reach
    $display("sch_loop_tb: modes xform %0d dpcm %0d bp %0d mid %0d two %0d", mode_count[ModeXform],
             mode_count[ModeDpcm], mode_count[ModeBp], mode_count[ModeMid], mode_count[ModeTwo]);
    $display("sch_loop_tb: DPCM blocks by predictor 1 to 7: %0d %0d %0d %0d %0d %0d %0d",
             predictor_count[1], predictor_count[2], predictor_count[3], predictor_count[4],
             predictor_count[5], predictor_count[6], predictor_count[7]);
    $display("sch_loop_tb: all blocks by predictor 1 to 7: %0d %0d %0d %0d %0d %0d %0d",
             predictor_offered[1], predictor_offered[2], predictor_offered[3], predictor_offered[4],
             predictor_offered[5], predictor_offered[6], predictor_offered[7]);
    $display("sch_loop_tb: left and own choice (other/DPCM): %0d %0d %0d %0d, budget-limited %0d",
             outcome_count[0][0], outcome_count[0][1], outcome_count[1][0], outcome_count[1][1],
             limited_count);
    if (SCENARIO != ScenarioNoise && SCENARIO != ScenarioBudget) begin
      for (int left = 0; left < 2; left++) begin
        for (int own = 0; own < 2; own++) begin
          // alternating content need not hold two DPCM blocks in a row
          if (outcome_count[left][own] == 0 && !(SCENARIO == ScenarioAlternate && left == own)) begin
            fail($sformatf("hypothesis outcome left %0d own %0d never seen", left, own));
          end
        end
      end
    end
    if (SCENARIO == ScenarioMixed) begin
      for (int index = 1; index < 8; index++) begin
        if (predictor_offered[index] == 0) begin
          fail($sformatf("no block with DPCM predictor %0d", index));
        end
      end
    end
    if (SCENARIO == ScenarioBudget && limited_count == 0) begin
      fail("no block was limited by the budget");
    end
    if (SCENARIO == ScenarioRate && rate_checked == 0) begin
      fail("no block was timed at full rate");
    end
    if (blocks_checked == 0) begin
      fail("no frame ran to its end");
    end

    $display("sch_loop_tb: feedback at most %0d clocks after the last candidate of its block",
             worst_latency);
    if (errors == 0) begin
      $display(
          "PASS sch_loop_tb: %0d blocks, %0d DPCM results, %0d timed at full rate, %0d latencies, %0d resets",
          blocks_checked, dpcm_checked, rate_checked, latency_checked, resets);
    end else begin
      $display("FAIL sch_loop_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
