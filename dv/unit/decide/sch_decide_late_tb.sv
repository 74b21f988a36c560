// =============================================================================
// sch_decide_late_tb.sv : decision with late and out-of-step evaluators
// =============================================================================

module sch_decide_late_tb
  import sch_pkg::*;
  import sch_pred_pkg::*;
  import sch_loop_tb_pkg::*;
#(
    parameter bit                  SCH_HAS_10BIT = 1'b1,
    parameter bit                  SCH_HAS_BP    = 1'b1,
    parameter logic [NumModes-1:0] CAND_PRESENT  = 5'b11111,
    parameter int                  SCENARIO      = 0,
    parameter int                  FRAMES        = 8
);

  localparam int Others = 4;
  localparam int Evaluators = Others + 1;
  localparam int EvalDpcm = Others;
  localparam int PortXform = 0;
  localparam int PortMid = 2;
  localparam int QueueDepth = 4;
  localparam int LaunchSpacing = 4;
  localparam int ResultFirst = 6;
  localparam int ResultLast = 9;
  localparam int ErrorLimit = 10;
  localparam int StallLimit = 3000;
  localparam int PhaseCycles = 300;
  localparam int ResetPercent = 30;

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

  sch_decide #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT),
      .SCH_HAS_BP   (SCH_HAS_BP),
      .CAND_PRESENT (CAND_PRESENT)
  ) u_dut (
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
  // Frame data from the model
  // ===========================================================================

  typedef struct packed {
    sch_tag_t                       tag;
    logic [QpW-1:0]                 qp;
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
  } block_t;

  block_t blocks      [];
  int     block_count;

  task automatic load_frame(int frame);
    int depth10, bpp, qp_init, budget, reserve_f, reserve_t, spr;
    block_count = loop_frame(frame, SCENARIO, SCH_HAS_10BIT, SCH_HAS_BP, int'(CAND_PRESENT));
    if (block_count <= 0) begin
      $display("FAIL sch_decide_late_tb: the model encoded no blocks for frame %0d", frame);
      $fatal(1, "no frame");
    end
    loop_config(depth10, bpp, qp_init, budget, reserve_f, reserve_t, spr);
    cfg.fmt           = '0;
    cfg.fmt.depth10   = depth10 != 0;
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
      item.qp       = QpW'(qp);
      item.mode     = sch_mode_e'(mode);
      item.block_qp = QpW'(block_qp);
      item.qp_ahead = QpW'(qp_ahead);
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
          item.recon[mode_index][pixel] = sch_ycc_t'(loop_cand_recon(index, mode_index, pixel));
        end
      end
      blocks[index] = item;
    end
  endtask

  // ===========================================================================
  // Watchdog and helpers
  // ===========================================================================

  int unsigned cycle = 0;
  int unsigned last_progress = 0;
  int unsigned errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress >= StallLimit) begin
      $display("FAIL sch_decide_late_tb: watchdog at cycle %0d, last output at %0d", cycle,
               last_progress);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_decide_late_tb: cycle %0d: %s", cycle, message);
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

  localparam int NoiseW = 2048;

  function automatic logic [NoiseW-1:0] noise();
    logic [NoiseW-1:0] bits;
    for (int word = 0; word < NoiseW / 32; word++) begin
      bits = (bits << 32) | NoiseW'($urandom());
    end
    return bits;
  endfunction

  // ===========================================================================
  // Traffic phases
  // ===========================================================================

  // Every evaluator draws its delay after the block is issued from a range of
  // its own, so the evaluators fall out of step with one another.
  int unsigned delay_low              [Evaluators];
  int unsigned delay_high             [Evaluators];
  int unsigned stall_percent;
  int unsigned issue_gap_percent;
  int unsigned coder_ready_percent;
  int unsigned coder_ready_since = '1;

  // A quarter of the phases run every evaluator at full speed, so that the
  // launches come four clocks apart against a stalling coder.
  task automatic new_phase();
    bit full_speed;
    full_speed = chance(25);
    for (int evaluator = 0; evaluator < Evaluators; evaluator++) begin
      case (full_speed ? 0 : $urandom() % 6)
        0: begin
          delay_low[evaluator]  = 0;
          delay_high[evaluator] = 2;
        end
        1, 2: begin
          delay_low[evaluator]  = 0;
          delay_high[evaluator] = 11;
        end
        3, 4: begin
          delay_low[evaluator]  = 6;
          delay_high[evaluator] = 30;
        end
        default: begin
          delay_low[evaluator]  = 20;
          delay_high[evaluator] = 60;
        end
      endcase
    end
    stall_percent     = full_speed ? 0 : pick(0, 4);
    issue_gap_percent = (full_speed || chance(50)) ? 0 : pick(10, 60);
    case ($urandom() % 5)
      0: coder_ready_percent = 100;
      1: coder_ready_percent = 70;
      2: coder_ready_percent = 30;
      3: coder_ready_percent = 5;
      default: coder_ready_percent = pick(40, 95);
    endcase
    if (coder_ready_percent != 100) begin
      coder_ready_since = '1;
    end else if (coder_ready_since == '1) begin
      coder_ready_since = cycle;
    end
  endtask

  function automatic int unsigned draw_delay(int evaluator);
    int unsigned delay;
    delay = pick(delay_low[evaluator], delay_high[evaluator]);
    if (chance(stall_percent)) begin
      delay += pick(30, 120);
    end
    return delay;
  endfunction

  // ===========================================================================
  // Evaluator models
  // ===========================================================================

  typedef struct packed {
    sch_tag_t         tag;
    logic [QpW-1:0]   qp;
    logic             offered;
    logic [DistW-1:0] distortion;
    logic [CostW-1:0] cost;
    sch_code_t        code;
    sch_blk_t         recon;
  } payload_t;

  typedef struct {
    int          block;
    int unsigned launched_at;
  } answer_t;

  logic     [Others-1:0] cand_valid;
  logic     [Others-1:0] cand_ready;
  payload_t              cand_payload[Others];

  // Payloads of the taken and not yet retired candidates of each port,
  // oldest first. The oldest is shown from the second clock after the later
  // of its transfer and the retire of the one before, noise otherwise.
  typedef struct {
    int          block;
    int unsigned taken_at;
    int unsigned shown_from;
  } held_t;

  held_t                    held        [    Others] [ $];
  int unsigned              last_retire [    Others];
  bit                       retired_once[    Others];
  logic        [Others-1:0] cand_retire;
  sch_code_t                held_code   [    Others];
  sch_blk_t                 held_recon  [    Others];
  int unsigned              retires;

  bit                       active;
  int                       issued;
  int                       launched;
  int                       sent        [    Others];
  int unsigned              ready_at    [Evaluators] [];
  int unsigned              accepted_at [    Others] [];
  answer_t                  answers     [         $];
  int unsigned              last_launch;
  bit                       launch_seen;
  logic                     dpcm_held;
  bit                       result_held;

  for (genvar port = 0; port < Others; port++) begin : g_cand
    assign cand[port].valid      = cand_valid[port];
    assign cand[port].tag        = cand_payload[port].tag;
    assign cand[port].qp         = cand_payload[port].qp;
    assign cand[port].offered    = cand_payload[port].offered;
    assign cand[port].distortion = cand_payload[port].distortion;
    assign cand[port].cost       = cand_payload[port].cost;
    assign cand[port].code       = held_code[port];
    assign cand[port].recon      = held_recon[port];
    assign cand_ready[port]      = cand[port].ready;
    assign cand_retire[port]     = cand[port].retire;
  end

  function automatic payload_t payload_of(int block, int mode);
    payload_t payload;
    payload.tag        = blocks[block].tag;
    payload.qp         = blocks[block].qp;
    payload.offered    = blocks[block].offered[mode];
    payload.distortion = blocks[block].distortion[mode];
    payload.cost       = blocks[block].cost[mode];
    payload.code       = blocks[block].code[mode];
    payload.recon      = blocks[block].recon[mode];
    return payload;
  endfunction

  task automatic clear_evaluators();
    issued   = 0;
    launched = 0;
    answers.delete();
    launch_seen = 1'b0;
    result_held = 1'b0;
    for (int port = 0; port < Others; port++) begin
      sent[port] = 0;
      held[port].delete();
      retired_once[port] = 1'b0;
    end
  endtask

  function automatic int unsigned later(int unsigned first, int unsigned second);
    return first > second ? first : second;
  endfunction

  // Counters of the cases the test must reach
  int unsigned out_of_step;
  int unsigned xform_before_mid;
  int unsigned next_waiting;
  int unsigned bank_waits;
  int unsigned held_late;
  int unsigned arrival_launches [Others];

  // Issue, candidate ports and the DPCM evaluator run in this one block, so
  // that their order within a clock is fixed. Each clock they act on what the
  // decision drove in the clock that ends here.
  always @(posedge clk) begin
    if (!active || !rst_n) begin
      cand_valid <= '0;
      dpcm_held  <= 1'b0;
      loop.held  <= 1'b0;
      loop.done  <= 1'b0;
      for (int port = 0; port < Others; port++) begin
        cand_payload[port] <= payload_t'(noise());
        held_code[port]    <= sch_code_t'(noise());
        held_recon[port]   <= sch_blk_t'(noise());
      end
    end else begin
      answer_t answer;
      bit      result_driven;

      // launch of the queue head
      if (loop.launch === 1'b1) begin
        if (!dpcm_held) begin
          fail("launch while the DPCM evaluator holds no block");
        end else begin
          if (launch_seen && cycle - last_launch < LaunchSpacing) begin
            fail($sformatf("launches %0d clocks apart", cycle - last_launch));
          end
          // candidates taken in the launch clock itself
          for (int port = 0; port < Others; port++) begin
            if (cand_valid[port] && cand_ready[port] && sent[port] == launched) begin
              arrival_launches[port]++;
            end
          end
          answer.block       = launched;
          answer.launched_at = cycle;
          answers.push_back(answer);
          last_launch = cycle;
          launch_seen = 1'b1;
          launched++;
        end
      end

      // issue, at most QueueDepth blocks ahead of the launches
      if (issued < block_count && issued - launched < QueueDepth && !chance(
              issue_gap_percent
          )) begin
        for (int evaluator = 0; evaluator < Evaluators; evaluator++) begin
          int unsigned due;
          due = cycle + 1 + draw_delay(evaluator);
          if (issued > 0 && due < ready_at[evaluator][issued-1]) begin
            due = ready_at[evaluator][issued-1];
          end
          ready_at[evaluator][issued] = due;
        end
        issued++;
      end

      // retire of the oldest held payload, at offset 4 of its block
      for (int port = 0; port < Others; port++) begin
        if (cand_retire[port] === 1'b1) begin
          if (!CAND_PRESENT[OtherMode[port]]) begin
            fail($sformatf("absent candidate %0d retired", port));
          end else if (held[port].size() == 0) begin
            fail($sformatf("candidate %0d retired with nothing held", port));
          end else begin
            bit at_offset;
            at_offset = 1'b0;
            foreach (answers[index]) begin
              at_offset |= answers[index].block == held[port][0].block &&
                  cycle - answers[index].launched_at == 5;
            end
            if (!at_offset) begin
              fail($sformatf(
                   "candidate %0d of block %0d retired outside offset 4 of its launch",
                   port,
                   held[port][0].block
                   ));
            end
            void'(held[port].pop_front());
            retires++;
            if (held[port].size() != 0) begin
              held[port][0].shown_from = later(held[port][0].taken_at, cycle) + 2;
            end
          end
          last_retire[port]  = cycle;
          retired_once[port] = 1'b1;
        end
      end

      // candidate ports, each in block order at its own pace
      for (int port = 0; port < Others; port++) begin
        if (cand_valid[port] && cand_ready[port]) begin
          held_t entry;
          entry.block    = sent[port];
          entry.taken_at = cycle;
          entry.shown_from = later(cycle, retired_once[port] ? last_retire[port] : 0) + 2;
          if (CAND_PRESENT[OtherMode[port]]) begin
            held[port].push_back(entry);
          end
          accepted_at[port][sent[port]] = cycle;
          if (sent[port] > 0) begin
            for (int other = 0; other < Others; other++) begin
              if (other != port && sent[other] < sent[port]) begin
                out_of_step++;
                break;
              end
            end
            if (port == PortXform && sent[PortMid] < sent[port]) begin
              xform_before_mid++;
            end
          end
          sent[port]++;
        end
        if (cand_valid[port] && !cand_ready[port]) begin
          bank_waits++;
        end
        if (!cand_valid[port] || cand_ready[port]) begin
          if (sent[port] < issued && cycle >= ready_at[port][sent[port]]) begin
            cand_valid[port]   <= 1'b1;
            cand_payload[port] <= payload_of(sent[port], OtherMode[port]);
          end else begin
            cand_valid[port]   <= 1'b0;
            cand_payload[port] <= payload_t'(noise());
          end
        end
      end

      // payload of the oldest held candidate in the clock that starts here
      for (int port = 0; port < Others; port++) begin
        if (held[port].size() != 0 && held[port][0].shown_from <= cycle + 1) begin
          held_code[port]  <= blocks[held[port][0].block].code[OtherMode[port]];
          held_recon[port] <= blocks[held[port][0].block].recon[OtherMode[port]];
        end else begin
          held_code[port]  <= sch_code_t'(noise());
          held_recon[port] <= sch_blk_t'(noise());
        end
      end

      // DPCM evaluator: holds its queue head once its own delay has passed
      dpcm_held <= launched < issued && cycle >= ready_at[EvalDpcm][launched];
      loop.held <= launched < issued && cycle >= ready_at[EvalDpcm][launched];
      loop.tag  <= launched < issued ? blocks[launched].tag : sch_tag_t'(noise());
      if (launched < issued && cycle < ready_at[EvalDpcm][launched]) begin
        bit others_in;
        others_in = 1'b1;
        for (int port = 0; port < Others; port++) begin
          others_in &= sent[port] > launched;
        end
        if (others_in) begin
          held_late++;
        end
      end

      // DPCM result from offset 6, held until the next block's offset 6 as
      // every register of the schedule is. Noise is driven only before the
      // first result after a reset.
      while (answers.size() != 0 && cycle - answers[0].launched_at > ResultLast) begin
        void'(answers.pop_front());
      end
      result_driven = 1'b0;
      loop.done <= 1'b0;
      foreach (answers[index]) begin
        int unsigned offset;
        int          block;
        offset = cycle - answers[index].launched_at;
        block  = answers[index].block;
        // last_dpcm seen in the clock that ends here, offsets 4 and 5
        if ((offset == 5 || offset == 6) && block > 0) begin
          if (loop.last_dpcm !== (blocks[block-1].mode == ModeDpcm)) begin
            fail($sformatf(
                 "block %0d: last_dpcm %b at offset %0d, block before chose mode %0d",
                 block,
                 loop.last_dpcm,
                 offset - 1,
                 blocks[block-1].mode
                 ));
          end
        end
        // decision registered at offset 7 while the next block waits
        if (offset == 8) begin
          for (int port = 0; port < Others; port++) begin
            if (sent[port] > block + 1 || (cand_valid[port] && !cand_ready[port])) begin
              next_waiting++;
              break;
            end
          end
        end
        if (offset >= ResultFirst && offset <= ResultLast) begin
          loop.done       <= offset == ResultFirst;
          loop.cost       <= blocks[block].cost[ModeDpcm];
          loop.distortion <= blocks[block].distortion[ModeDpcm];
          loop.code       <= blocks[block].code[ModeDpcm];
          loop.recon      <= blocks[block].recon[ModeDpcm];
          result_driven = 1'b1;
        end
      end
      if (!result_driven && !result_held) begin
        loop.cost       <= CostW'($urandom());
        loop.distortion <= DistW'($urandom());
        loop.code       <= sch_code_t'(noise());
        loop.recon      <= sch_blk_t'(noise());
      end
      result_held |= result_driven;
    end
  end

  logic code_ready;
  assign code.ready = code_ready;

  always @(posedge clk) begin
    code_ready <= active && chance(coder_ready_percent);
  end

  // ===========================================================================
  // Checks against the model
  // ===========================================================================

  int          code_seen;
  int          rec_seen;
  int          fb_seen;
  int unsigned stall_cycles;
  int unsigned latency_checked;
  int unsigned fb_at            [];
  int unsigned blocks_checked;
  int unsigned mode_count       [NumModes];
  logic        was_reset = 1'b1;

  // The feedback of a block is due 12 clocks after its last non-DPCM
  // candidate, or four clocks after the block before when that one left
  // later (design description, section 11.1). It is checked where the DPCM
  // evaluator held the block first and the coder has not stalled since.
  task automatic check_latency(int block);
    int unsigned last;
    int unsigned due;
    fb_at[block] = cycle;
    last = 0;
    for (int port = 0; port < Others; port++) begin
      if (accepted_at[port][block] > last) begin
        last = accepted_at[port][block];
      end
    end
    if (coder_ready_percent != 100 || coder_ready_since > last ||
        ready_at[EvalDpcm][block] + 1 > last) begin
      return;
    end
    // seen here one clock after it is registered
    due = last + 13;
    if (block > 0 && fb_at[block-1] + 4 > due) begin
      due = fb_at[block-1] + 4;
    end
    if (cycle > due) begin
      fail($sformatf("block %0d: feedback %0d clocks late", block, cycle - due));
    end
    latency_checked++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      was_reset <= 1'b1;
    end else begin
      // first clock after a reset: nothing offered, nothing launched
      if (was_reset && (code.valid !== 1'b0 || rec.valid !== 1'b0 || fb.valid !== 1'b0 ||
                        loop.launch !== 1'b0)) begin
        fail($sformatf(
             "outputs not clear after reset: code %b rec %b fb %b launch %b",
             code.valid,
             rec.valid,
             fb.valid,
             loop.launch
             ));
      end
      was_reset <= 1'b0;

      if (code.valid === 1'b1 && code_ready) begin
        if (code_seen >= block_count) begin
          fail("code beyond the last block of the frame");
        end else begin
          block_t item;
          item = blocks[code_seen];
          if (code.tag != item.tag) begin
            fail($sformatf(
                 "block %0d: code of slice %0d n %0d, expected slice %0d n %0d",
                 code_seen,
                 code.tag.slice,
                 code.tag.n,
                 item.tag.slice,
                 item.tag.n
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
          end else if (code.code != item.code[item.mode]) begin
            fail($sformatf(
                 "block %0d (slice %0d n %0d): code of mode %0d differs",
                 code_seen,
                 item.tag.slice,
                 item.tag.n,
                 item.mode
                 ));
          end else if (code.cost != item.cost[item.mode] || code.qp != item.block_qp) begin
            fail($sformatf(
                 "block %0d: cost %0d QP %0d, expected %0d %0d",
                 code_seen,
                 code.cost,
                 code.qp,
                 item.cost[item.mode],
                 item.block_qp
                 ));
          end
          mode_count[item.mode]++;
        end
        code_seen++;
        last_progress <= cycle;
      end
      if (code.valid === 1'b1 && !code_ready) begin
        stall_cycles++;
      end

      if (rec.valid === 1'b1) begin
        if (rec_seen >= block_count) begin
          fail("rec pulse beyond the last block of the frame");
        end else begin
          block_t item;
          item = blocks[rec_seen];
          if (rec.tag != item.tag || rec.mode != item.mode || rec.qp != item.block_qp) begin
            fail($sformatf(
                 "block %0d: rec slice %0d n %0d mode %0d QP %0d, expected slice %0d n %0d mode %0d QP %0d",
                 rec_seen,
                 rec.tag.slice,
                 rec.tag.n,
                 rec.mode,
                 rec.qp,
                 item.tag.slice,
                 item.tag.n,
                 item.mode,
                 item.block_qp
                 ));
          end else if (rec.pix != item.recon[item.mode]) begin
            fail($sformatf("block %0d: reconstruction of mode %0d differs", rec_seen, item.mode));
          end
        end
        rec_seen++;
      end

      if (fb.valid === 1'b1) begin
        if (fb_seen >= block_count) begin
          fail("feedback pulse beyond the last block of the frame");
        end else begin
          block_t item;
          item = blocks[fb_seen];
          check_latency(fb_seen);
          if (fb.tag != item.tag || fb.pix != item.recon[item.mode]) begin
            fail($sformatf("block %0d: feedback tag or pixels differ", fb_seen));
          end else if (fb.k != item.k_left || fb.qp_ahead != item.qp_ahead) begin
            fail($sformatf(
                 "block %0d (slice %0d n %0d mode %0d): k %h QP ahead %0d, expected %h %0d",
                 fb_seen,
                 item.tag.slice,
                 item.tag.n,
                 item.mode,
                 fb.k,
                 fb.qp_ahead,
                 item.k_left,
                 item.qp_ahead
                 ));
          end
        end
        fb_seen++;
      end
    end
  end

  // ===========================================================================
  // Frames
  // ===========================================================================

  int unsigned resets;

  // Reset moves at the falling edge, so that it is low for exactly the given
  // count of rising edges as every checker sees them.
  task automatic reset_block(int unsigned clocks);
    active = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    last_progress <= cycle;
  endtask

  task automatic run_frame(int frame);
    int reset_after;
    load_frame(frame);
    for (int evaluator = 0; evaluator < Evaluators; evaluator++) begin
      ready_at[evaluator] = new[block_count];
    end
    for (int port = 0; port < Others; port++) begin
      accepted_at[port] = new[block_count];
    end
    fb_at = new[block_count];
    clear_evaluators();
    code_seen = 0;
    rec_seen = 0;
    fb_seen = 0;
    reset_after = (frame != 0 && chance(ResetPercent)) ? pick(1, block_count) : -1;

    new_phase();
    active = 1'b1;
    while (code_seen < block_count || rec_seen < block_count || fb_seen < block_count) begin
      @(posedge clk);
      if (cycle % PhaseCycles == 0) begin
        new_phase();
      end
      if (reset_after >= 0 && fb_seen >= reset_after) begin
        break;
      end
    end

    if (reset_after >= 0 && fb_seen >= reset_after) begin
      // abandon the frame in mid-traffic, with the shortest reset at times
      repeat (pick(0, 6)) @(posedge clk);
      reset_block(pick(1, 3));
      resets++;
      $display("sch_decide_late_tb: frame %0d reset at cycle %0d after %0d of %0d blocks", frame,
               cycle, fb_seen, block_count);
      return;
    end

    active = 1'b0;
    repeat (12) @(posedge clk);
    if (code_seen != block_count || rec_seen != block_count || fb_seen != block_count) begin
      fail($sformatf(
           "frame %0d: %0d codes, %0d rec and %0d feedback pulses for %0d blocks",
           frame,
           code_seen,
           rec_seen,
           fb_seen,
           block_count
           ));
    end
    for (int port = 0; port < Others; port++) begin
      if (held[port].size() != 0) begin
        fail($sformatf(
             "frame %0d: candidate %0d still holds %0d payloads", frame, port, held[port].size()));
      end
    end
    if (issued != block_count || launched != block_count) begin
      fail($sformatf(
           "frame %0d: %0d blocks issued and %0d launched of %0d",
           frame,
           issued,
           launched,
           block_count
           ));
    end
    blocks_checked += block_count;
    $display("sch_decide_late_tb: frame %0d, %0d blocks in %0d slices per row checked", frame,
             block_count, cfg.fmt.spr);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int unsigned seed;
    string missing;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    loop_seed(int'(seed));
    $display("START sch_decide_late_tb: scenario %0d, %0d frames, seed %0d", SCENARIO, FRAMES,
             seed);

    rst_n               = 1'b0;
    active              = 1'b0;
    code_ready          = 1'b0;
    cfg.fmt             = '0;
    cfg.win             = '0;
    cfg.qpt             = '0;
    cfg.lambda          = '0;
    block_count         = 0;
    coder_ready_percent = 100;
    repeat (pick(1, 3)) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    for (int frame = 0; frame < FRAMES; frame++) begin
      run_frame(frame);
    end

    $display("sch_decide_late_tb: modes xform %0d dpcm %0d bp %0d mid %0d two %0d",
             mode_count[ModeXform], mode_count[ModeDpcm], mode_count[ModeBp], mode_count[ModeMid],
             mode_count[ModeTwo]);
    $display(
        "sch_decide_late_tb: out of step %0d (xform before mid %0d), decisions with the next block waiting %0d",
        out_of_step, xform_before_mid, next_waiting);
    $display(
        "sch_decide_late_tb: candidate waits %0d, DPCM late %0d, coder stalls %0d, latencies %0d",
        bank_waits, held_late, stall_cycles, latency_checked);

    $display(
        "sch_decide_late_tb: launches with the score arriving, xform %0d bp %0d mid %0d two %0d",
        arrival_launches[0], arrival_launches[1], arrival_launches[2], arrival_launches[3]);

    // cases the stimulus must reach
    missing = "";
    if (xform_before_mid == 0) missing = {missing, " xform-before-mid"};
    if (next_waiting == 0) missing = {missing, " next-block-waiting"};
    if (bank_waits == 0) missing = {missing, " candidate-waits"};
    if (held_late == 0) missing = {missing, " dpcm-late"};
    if (stall_cycles == 0) missing = {missing, " coder-backpressure"};
    if (latency_checked == 0) missing = {missing, " latency"};
    if (blocks_checked == 0) missing = {missing, " whole-frame"};
    if (missing != "") begin
      fail({"stimulus too weak:", missing});
    end

    if (errors == 0) begin
      $display("PASS sch_decide_late_tb: %0d blocks in whole frames, %0d resets, %0d retires",
               blocks_checked, resets, retires);
    end else begin
      $display("FAIL sch_decide_late_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
