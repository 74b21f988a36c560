// =============================================================================
// sch_decide_tb.sv : decision testbench with reference rules
// =============================================================================

module sch_decide_tb
  import sch_pkg::*;
  import sch_pred_pkg::*;
#(
    parameter bit                  SCH_HAS_10BIT = 1'b1,
    parameter bit                  SCH_HAS_BP    = 1'b1,
    parameter logic [NumModes-1:0] CAND_PRESENT  = 5'b11111,
    parameter int                  BLOCKS        = 20000
);

  localparam int Cands = NumModes;
  localparam int CandXform = int'(ModeXform);
  localparam int CandDpcm = int'(ModeDpcm);
  localparam int CandBp = int'(ModeBp);
  localparam int CandMid = int'(ModeMid);
  localparam int CandTwo = int'(ModeTwo);
  localparam int CostMax = (1 << CostW) - 1;
  localparam int PhaseCycles = 500;
  localparam int ResetOdds = 6000;
  localparam int ErrorLimit = 10;
  localparam int Lookahead = 6;
  localparam int FullSpeedBlocks = 200;
  localparam int StallLimit = 4000;
  localparam int CycleLimit = 60 * BLOCKS + 20000;

  // tie order of the format, first wins
  localparam int TieOrder[Cands] = '{CandTwo, CandXform, CandDpcm, CandBp, CandMid};

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  sch_cand_if cand[Cands] (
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
  sch_loop_if loop (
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
      .xform(cand[CandXform]),
      .bp   (cand[CandBp]),
      .mid  (cand[CandMid]),
      .two  (cand[CandTwo]),
      .loop (loop),
      .cfg  (cfg),
      .code (code),
      .rec  (rec),
      .fb   (fb)
  );

  // ===========================================================================
  // Candidate drivers
  // ===========================================================================

  typedef struct {
    sch_tag_t         tag;
    logic [QpW-1:0]   qp;
    logic             offered;
    logic [DistW-1:0] distortion;
    logic [CostW-1:0] cost;
    sch_code_t        code;
    sch_blk_t         recon;
  } cand_item_t;

  logic       [Cands-1:0] drive_valid;
  logic       [Cands-1:0] seen_ready;
  logic       [Cands-1:0] seen_retire;
  cand_item_t             drive_item  [Cands];
  // Stand-in for the evaluators' holds: the payloads of the taken and not
  // yet retired candidates, oldest first, the oldest on code and recon
  cand_item_t             held_items  [Cands] [$];
  sch_code_t              drive_code  [Cands];
  sch_blk_t               drive_recon [Cands];

  for (genvar index = 0; index < Cands; index++) begin : g_drive
    assign cand[index].valid      = drive_valid[index];
    assign cand[index].tag        = drive_item[index].tag;
    assign cand[index].qp         = drive_item[index].qp;
    assign cand[index].offered    = drive_item[index].offered;
    assign cand[index].distortion = drive_item[index].distortion;
    assign cand[index].cost       = drive_item[index].cost;
    assign cand[index].code       = drive_code[index];
    assign cand[index].recon      = drive_recon[index];
    assign seen_ready[index]      = cand[index].ready;
    assign seen_retire[index]     = cand[index].retire;
  end

  logic code_ready;
  assign code.ready = code_ready;

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  int unsigned cycle = 0;
  int unsigned last_progress = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= CycleLimit || cycle - last_progress >= StallLimit) begin
      $display("FAIL sch_decide_tb: watchdog at cycle %0d, last output at %0d", cycle,
               last_progress);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // DPCM responder
  // ===========================================================================

  // Stands in for the DPCM evaluator: it queues the DPCM candidates of the
  // blocks in order and answers each launch at offset 6 with the next one.
  typedef struct {
    cand_item_t  item;
    int unsigned due;
  } answer_t;

  cand_item_t dpcm_queue  [$];
  answer_t    dpcm_answers[$];
  logic       dpcm_ready;

  assign cand[CandDpcm].ready = dpcm_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      dpcm_queue.delete();
      dpcm_answers.delete();
      dpcm_ready <= 1'b0;
      loop.held  <= 1'b0;
      loop.done  <= 1'b0;
    end else begin
      if (cand[CandDpcm].valid && dpcm_ready) begin
        dpcm_queue.push_back(drive_item[CandDpcm]);
      end
      if (loop.launch) begin
        answer_t answer;
        if (dpcm_queue.size() == 0) begin
          fail("launch without a DPCM candidate");
        end else begin
          answer.item = dpcm_queue.pop_front();
          answer.due  = cycle + 6;
          dpcm_answers.push_back(answer);
        end
      end
      loop.done <= 1'b0;
      if (dpcm_answers.size() != 0 && dpcm_answers[0].due == cycle) begin
        answer_t answer;
        answer = dpcm_answers.pop_front();
        loop.done       <= 1'b1;
        loop.cost       <= answer.item.offered ? answer.item.cost : CostW'(CostMax);
        loop.distortion <= answer.item.distortion;
        loop.code       <= answer.item.code;
        loop.recon      <= answer.item.recon;
      end
      dpcm_ready <= 1'b1;
      loop.held  <= dpcm_queue.size() != 0;
      if (dpcm_queue.size() != 0) begin
        loop.tag <= dpcm_queue[0].tag;
      end
    end
  end

  // ===========================================================================
  // Reference state
  // ===========================================================================

  typedef struct {
    sch_tag_t tag;
    logic [QpW-1:0] qp;
    logic [CostW-1:0] cost;
    sch_code_t code;
    sch_mode_e mode;
    sch_blk_t pix;
    logic [2:0][3:0][KW-1:0] k_given;
  } expect_t;

  typedef struct {
    sch_tag_t       tag;
    sch_blk_t       pix;
    sch_kctx_t      k;
    logic [QpW-1:0] qp_ahead;
  } feedback_t;

  cand_item_t  source_queue          [          Cands] [    $];
  expect_t     expected_code         [              $];
  expect_t     expected_rec          [              $];
  feedback_t   expected_fb           [              $];
  longint      full_reference        [MaxSlicesPerRow];
  sch_qpt_t    qp_table              [ QpTableEntries];
  sch_tag_t    frame_plan            [              $];

  longint      used_reference        [MaxSlicesPerRow];
  longint      used_output           [MaxSlicesPerRow];
  int unsigned rate;
  logic        depth10;
  int unsigned reserve_f;
  int unsigned reserve_t;
  longint      budget;
  longint      lambda_table          [  LambdaEntries];
  int unsigned frames = 0;

  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned rec_checked = 0;
  int unsigned fb_checked = 0;
  int unsigned resets = 0;
  int unsigned first_accesses = 0;
  int unsigned stall_cycles = 0;
  int unsigned qualifying_blocks = 0;
  int unsigned edge_taken = 0;
  int unsigned edge_refused = 0;
  int unsigned last_block_edges = 0;
  int unsigned wide_frames = 0;
  int unsigned tie_hits              [          Cands] [Cands];
  int unsigned chosen_count          [          Cands];

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_decide_tb: cycle %0d: %s", cycle, message);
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

  function automatic bit usable(input int index);
    return CAND_PRESENT[index] && (index != CandBp || SCH_HAS_BP);
  endfunction

  // ===========================================================================
  // Frames
  // ===========================================================================

  task automatic new_frame();
    int unsigned spr;
    int unsigned width;
    int unsigned last_width;
    int unsigned segments;
    int unsigned slice_rows;
    int unsigned least_blocks;
    int unsigned per_block;

    depth10 = SCH_HAS_10BIT && chance(35);
    if (depth10) begin
      cfg.fmt.bpp = 4'd10;
    end else begin
      cfg.fmt.bpp = chance(50) ? 4'd6 : 4'd8;
    end
    cfg.fmt.depth10 = depth10;
    rate            = rate_index(depth10, cfg.fmt.bpp);
    reserve_f       = reserve_forced(rate);
    reserve_t       = reserve_tail(depth10);

    // slice geometry, legal for the rate
    spr             = chance(50) ? MaxSlicesPerRow : pick(1, MaxSlicesPerRow);
    if (frames == 0) begin
      spr = MaxSlicesPerRow;
    end
    width        = pick(8, 12);
    last_width   = chance(50) ? width : pick(1, width);
    per_block    = 16 * cfg.fmt.bpp;
    least_blocks = (reserve_t + per_block - reserve_f - 1) / (per_block - reserve_f);
    segments     = (least_blocks + width - 1) / width + pick(0, 2);
    slice_rows   = pick(1, 2);
    budget       = longint'(width * segments) * per_block;
    if (spr == MaxSlicesPerRow) begin
      wide_frames++;
    end

    cfg.fmt.budget    = BudgetW'(budget);
    cfg.fmt.reserve_f = 8'(reserve_f);
    cfg.fmt.reserve_t = 10'(reserve_t);
    cfg.fmt.spr       = SliceColW'(spr);
    cfg.fmt.slice_w   = DimW'(8 * width);
    cfg.fmt.slice_h   = DimW'(2 * segments);
    cfg.fmt.qp_init   = QpW'(pick(0, qp_max(depth10)));

    for (int q = 0; q < LambdaEntries; q++) begin
      case ($urandom() % 3)
        0: lambda_table[q] = 20 << q;
        1: lambda_table[q] = $urandom() % (1 << LambdaW);
        default: lambda_table[q] = $urandom() % 4096;
      endcase
      cfg.lambda[q] = LambdaW'(lambda_table[q]);
    end
    for (int entry = 0; entry < QpTableEntries; entry++) begin
      qp_table[entry].th = ThW'(int'($urandom() % 2000) - 1000);
      qp_table[entry].qp = QpW'($urandom() % 24);
      cfg.qpt[entry]     = qp_table[entry];
    end

    // coding order: every slice of a slice row, segment by segment
    frame_plan.delete();
    for (int slice_row = 0; slice_row < int'(slice_rows); slice_row++) begin
      for (int segment = 0; segment < int'(segments); segment++) begin
        for (int column = 0; column < int'(spr); column++) begin
          int unsigned blocks;
          blocks = (column == int'(spr) - 1) ? last_width : width;
          for (int col = 0; col < int'(blocks); col++) begin
            sch_tag_t tag;
            tag = '0;
            tag.slice = SliceIdxW'(slice_row * spr + column);
            tag.slice_col = SliceColW'(column);
            tag.slice_row = SliceRowW'(slice_row);
            tag.col = BlockColW'(col);
            tag.slice_x0 = BlockColW'(column * width);
            tag.slice_blocks = BlockColW'(blocks);
            tag.row = BlockRowW'(segment);
            tag.n = BlockNumW'(segment * blocks + col);
            tag.nb = BlockNumW'(segments * blocks);
            tag.seg_first = col == 0;
            tag.seg_last = col == int'(blocks) - 1;
            tag.slice_last = tag.n == tag.nb - 1;
            tag.row_last = tag.seg_last && column == int'(spr) - 1 && segment == int'(segments) - 1;
            tag.frame_last = tag.row_last && slice_row == int'(slice_rows) - 1;
            frame_plan.push_back(tag);
          end
        end
      end
    end
    frames++;
  endtask

  // ===========================================================================
  // Candidate sets
  // ===========================================================================

  function automatic sch_code_t random_code(input int index);
    sch_code_t code_value;
    logic [$bits(sch_code_t)-1:0] bits;
    for (int word = 0; word < ($bits(sch_code_t) + 31) / 32; word++) begin
      bits = (bits << 32) | $bits(sch_code_t)'($urandom());
    end
    code_value = bits;
    code_value.mode = sch_mode_e'(index);
    return code_value;
  endfunction

  function automatic sch_blk_t random_recon();
    logic [$bits(sch_blk_t)-1:0] bits;
    for (int word = 0; word < $bits(sch_blk_t) / 32; word++) begin
      bits = (bits << 32) | $bits(sch_blk_t)'($urandom());
    end
    return bits;
  endfunction

  function automatic logic [DistW-1:0] random_distortion();
    case ($urandom() % 4)
      0: return '0;
      1: return DistW'($urandom() % 4096);
      2: return DistW'($urandom() % (1 << 20));
      default: return DistW'($urandom());
    endcase
  endfunction

  function automatic logic [CostW-1:0] random_cost();
    return chance(50) ? CostW'(pick(0, CostMax)) : CostW'(pick(100, 400));
  endfunction

  function automatic longint weight(input cand_item_t item, input longint lambda);
    return 16 * longint'(item.distortion) + lambda * longint'(item.cost);
  endfunction

  // Budget rule of the format, written as the sum
  function automatic bit fits(input longint used, input longint cost, input sch_tag_t tag);
    return used + cost + longint'(reserve_f) * (longint'(tag.nb) - longint'(tag.n) - 1) +
        longint'(reserve_t) <= budget;
  endfunction

  // Cost cap of the format: the raw block cost 16 (3N + 2) up to QP N - 2,
  // three block budgets above
  function automatic longint cost_limit(input int block_qp);
    int depth;
    depth = depth10 ? 10 : 8;
    if (block_qp <= depth - 2) return 16 * (3 * depth + 2);
    return 48 * longint'(cfg.fmt.bpp);
  endfunction

  function automatic bit under_cap(input int index, input longint cost, input int block_qp);
    return !(index inside {CandXform, CandDpcm, CandBp}) || cost <= cost_limit(block_qp);
  endfunction

  // k a block leaves in its column and the QP of block n + 8, written out
  // from the format
  function automatic feedback_t feedback_of(input expect_t chosen, input longint used_before);
    feedback_t result;
    longint    full;
    int        index;
    int        qp;
    result.tag = chosen.tag;
    result.pix = chosen.pix;
    for (int comp = 0; comp < 3; comp++) begin
      for (int group = 0; group < 4; group++) begin
        longint sum;
        int     length;
        sum = 0;
        for (int pixel = 0; pixel < 4; pixel++) begin
          sum += longint'(chosen.code.comp[comp].val[4*group+pixel]);
        end
        sum    = sum / 4;
        length = 0;
        while (sum != 0) begin
          length++;
          sum = sum / 2;
        end
        if (length > (depth10 ? 13 : 11)) begin
          length = depth10 ? 13 : 11;
        end
        result.k[comp][group] = (chosen.mode inside {ModeXform, ModeDpcm, ModeBp}) ?
            KW'(length) : chosen.k_given[comp][group];
      end
    end
    full = (chosen.tag.n == '0) ? longint'(reserve_t) : full_reference[chosen.tag.slice_col];
    full = full + longint'(chosen.cost) - 16 * longint'(cfg.fmt.bpp);
    if (full < -32768) full = -32768;
    if (full > 32767) full = 32767;
    full_reference[chosen.tag.slice_col] = full;
    index = 0;
    for (int entry = 1; entry < QpTableEntries; entry++) begin
      if (full >= longint'(qp_table[entry].th)) index++;
    end
    qp = int'(qp_table[index].qp);
    result.qp_ahead = QpW'(qp > (depth10 ? 19 : 15) ? (depth10 ? 19 : 15) : qp);
    return result;
  endfunction

  task automatic generate_block();
    sch_tag_t             tag;
    cand_item_t           item        [Cands];
    logic       [QpW-1:0] qp;
    longint               lambda;
    longint               used_before;
    longint               room;
    bit                   qualifying;
    int                   style;
    int                   first;
    int                   second;
    int                   chosen;
    longint               best;
    int                   edge_index;
    int                   edge_delta;
    expect_t              expected;

    tag = frame_plan.pop_front();
    qp = QpW'(pick(0, qp_max(depth10)));
    lambda = lambda_table[qp];
    used_before = (tag.n == '0) ? 0 : used_reference[tag.slice_col];
    room = budget - longint'(reserve_t) - longint'(reserve_f) *
        (longint'(tag.nb) - longint'(tag.n) - 1) - used_before;

    // 0 random, 1 equal weights for a pair, 2 a candidate at the budget edge
    case ($urandom() % 10)
      0, 1, 2, 3: style = 0;
      4, 5, 6: style = 1;
      default: style = 2;
    endcase
    if (tag.slice_last && chance(70)) begin
      style = 2;
    end

    first  = -1;
    second = -1;
    if (style == 1) begin
      for (int attempt = 0; attempt < 20 && second < 0; attempt++) begin
        first  = $urandom() % Cands;
        second = $urandom() % Cands;
        if (first == second || !usable(first) || !usable(second)) begin
          second = -1;
        end
      end
      if (second < 0) begin
        style = 0;
      end
    end

    qualifying = CAND_PRESENT[CandTwo] && style != 2 &&
        (chance(20) || (style == 1 && (first == CandTwo || second == CandTwo)));

    for (int index = 0; index < Cands; index++) begin
      item[index].tag        = tag;
      item[index].qp         = qp;
      item[index].offered    = chance(80);
      item[index].distortion = random_distortion();
      item[index].cost       = random_cost();
      item[index].code       = random_code(index);
      item[index].recon      = random_recon();
      if (qualifying && chance(30)) begin
        item[index].distortion = '0;
      end
    end

    // Every evaluator gets the block's k from the neighbourhood store. The
    // midpoint and two-color codes carry none, so theirs stay random.
    for (int comp = 0; comp < 3; comp++) begin
      item[CandXform].code.comp[comp].k = item[CandDpcm].code.comp[comp].k;
      item[CandBp].code.comp[comp].k    = item[CandDpcm].code.comp[comp].k;
    end
    item[CandMid].offered = 1'b1;
    item[CandMid].cost    = CostW'(chance(70) ? mid_cost(rate) : pick(1, reserve_f));
    item[CandTwo].offered = qualifying;
    if (qualifying) begin
      item[CandTwo].distortion = '0;
      item[CandTwo].cost =
          CostW'(chance(70) ? two_cost(depth10, item[CandTwo].code.two) : pick(1, reserve_f));
    end

    // The pair costs at most R_f, so both fit the budget, and every other
    // candidate weighs more.
    if (style == 1) begin
      longint cost_first;
      longint distortion_first;
      int     step;
      for (int index = 0; index < Cands; index++) begin
        if (index != first && index != second && index != CandTwo) begin
          if (qualifying) begin
            item[index].distortion = DistW'(1 + $urandom() % 1000);
          end else begin
            item[index].distortion = DistW'(1 << 30);
          end
          if (index != CandMid) begin
            item[index].cost = CostW'(pick(reserve_f + 1, CostMax));
          end
        end
      end
      item[first].offered  = 1'b1;
      item[second].offered = 1'b1;
      if (qualifying) begin
        cost_first = pick(0, reserve_f);
        if (first != CandTwo && second != CandTwo) begin
          cost_first = pick(0, item[CandTwo].cost);
        end
        item[first].distortion  = '0;
        item[second].distortion = '0;
        item[first].cost        = CostW'(cost_first);
        item[second].cost       = CostW'(cost_first);
      end else begin
        cost_first = pick(0, reserve_f);
        distortion_first = $urandom() % (1 << 20) + 2 * lambda;
        step = (first == CandMid || second == CandMid) ? 0 : int'($urandom() % 5) - 2;
        if (cost_first + 16 * step < 0 || cost_first + 16 * step > room) begin
          step = 0;
        end
        item[first].cost        = CostW'(cost_first);
        item[first].distortion  = DistW'(distortion_first);
        item[second].cost       = CostW'(cost_first + 16 * step);
        item[second].distortion = DistW'(distortion_first - lambda * step);
      end
    end

    // Every other candidate weighs at least 16 * 2^31, more than any weight
    // the edge candidate can reach.
    edge_index = -1;
    edge_delta = 0;
    if (style == 2 && room >= 1 && room < cost_limit(int'(qp))) begin
      for (int attempt = 0; attempt < 8 && edge_index < 0; attempt++) begin
        int index;
        index = $urandom() % 3;
        if (usable(index)) begin
          edge_index = index;
        end
      end
      if (edge_index >= 0) begin
        edge_delta = int'($urandom() % 3) - 1;
        for (int index = 0; index < Cands; index++) begin
          item[index].distortion = DistW'(1) << 31;
        end
        item[edge_index].offered    = 1'b1;
        item[edge_index].distortion = DistW'($urandom() % 64);
        item[edge_index].cost       = CostW'(room + edge_delta);
      end
    end

    // reference decision, candidates visited in tie order
    qualifying = CAND_PRESENT[CandTwo] && item[CandTwo].offered;
    chosen = -1;
    best = 0;
    for (int order = 0; order < Cands; order++) begin
      int index;
      index = TieOrder[order];
      if (!usable(index) || !item[index].offered) continue;
      if (qualifying && item[index].distortion != 0) continue;
      if (!fits(used_before, longint'(item[index].cost), tag)) continue;
      if (!under_cap(index, item[index].cost, int'(qp))) continue;
      if (chosen < 0 || weight(item[index], lambda) < best) begin
        chosen = index;
        best   = weight(item[index], lambda);
      end
    end
    if (chosen < 0) begin
      fail($sformatf("stimulus left no candidate for slice %0d block %0d", tag.slice, tag.n));
      chosen = CandMid;
    end

    // coverage of the rules
    for (int index = 0; index < Cands; index++) begin
      if (index != chosen && usable(
              index
          ) && item[index].offered && (!qualifying || item[index].distortion == 0) && under_cap(
              index, item[index].cost, int'(qp)
          ) && fits(
              used_before, longint'(item[index].cost), tag
          ) && weight(
              item[index], lambda
          ) == best) begin
        tie_hits[chosen][index]++;
      end
    end
    if (edge_index >= 0) begin
      if ((edge_delta <= 0 && chosen == edge_index) || edge_delta > 0) begin
        if (edge_delta <= 0) begin
          edge_taken++;
        end else begin
          edge_refused++;
        end
        if (tag.slice_last) begin
          last_block_edges++;
        end
      end
    end
    if (qualifying) begin
      qualifying_blocks++;
    end
    chosen_count[chosen]++;
    used_reference[tag.slice_col] = used_before + longint'(item[chosen].cost);

    expected.tag = tag;
    expected.cost = item[chosen].cost;
    expected.code = item[chosen].code;
    for (int comp = 0; comp < 3; comp++) begin
      expected.k_given[comp] = item[CandDpcm].code.comp[comp].k;
    end
    expected.mode = sch_mode_e'(chosen);
    expected.pix  = item[chosen].recon;
    case (chosen)
      CandMid: expected.qp = qp_max(depth10);
      CandTwo: expected.qp = '0;
      default: expected.qp = qp;
    endcase
    expected_code.push_back(expected);
    expected_rec.push_back(expected);
    expected_fb.push_back(feedback_of(expected, used_before));

    for (int index = 0; index < Cands; index++) begin
      if (CAND_PRESENT[index]) begin
        source_queue[index].push_back(item[index]);
      end
    end
  endtask

  // ===========================================================================
  // Output checks
  // ===========================================================================

  int unsigned full_speed_last = 0;
  int unsigned full_speed_gap = 0;
  bit          full_speed = 1'b0;
  logic        was_reset;
  logic        armed = 1'b0;

  task automatic check_outputs();
    expect_t expected;

    if (!armed) begin
      armed = 1'b1;
      was_reset = !rst_n;
      return;
    end
    if (was_reset) begin
      if (code.valid !== 1'b0 || rec.valid !== 1'b0 || seen_ready !== '0) begin
        fail(
            $sformatf(
            "outputs not clear in reset: code %b rec %b ready %b", code.valid, rec.valid, seen_ready
            ));
      end
    end else begin
      for (int index = 0; index < Cands; index++) begin
        if (!CAND_PRESENT[index] && seen_ready[index] !== 1'b1) begin
          fail($sformatf("absent candidate %0d not ready", index));
        end
      end
    end
    was_reset = !rst_n;
    if (!rst_n) begin
      return;
    end

    if (rec.valid === 1'b1) begin
      if (expected_rec.size() == 0) begin
        fail("rec pulse without a block");
      end else begin
        expected = expected_rec.pop_front();
        if (rec.tag !== expected.tag || rec.mode !== expected.mode || rec.qp !== expected.qp ||
            rec.pix !== expected.pix) begin
          fail($sformatf(
               "rec slice %0d block %0d: mode %0d qp %0d, expected mode %0d qp %0d%s",
               expected.tag.slice,
               expected.tag.n,
               rec.mode,
               rec.qp,
               expected.mode,
               expected.qp,
               rec.pix !== expected.pix ? ", pixels differ" : ""
               ));
        end
        rec_checked++;
      end
    end

    if (fb.valid === 1'b1) begin
      if (expected_fb.size() == 0) begin
        fail("feedback pulse without a block");
      end else begin
        feedback_t expected_feedback;
        expected_feedback = expected_fb.pop_front();
        if (fb.tag !== expected_feedback.tag || fb.pix !== expected_feedback.pix ||
            fb.k !== expected_feedback.k || fb.qp_ahead !== expected_feedback.qp_ahead) begin
          fail($sformatf(
               "feedback slice %0d block %0d: k %h qp_ahead %0d, expected k %h qp_ahead %0d",
               expected_feedback.tag.slice,
               expected_feedback.tag.n,
               fb.k,
               fb.qp_ahead,
               expected_feedback.k,
               expected_feedback.qp_ahead
               ));
        end
        fb_checked++;
      end
    end

    if (code.valid === 1'b1 && code_ready) begin
      if (expected_code.size() == 0) begin
        fail("code without a block");
      end else begin
        longint limit;
        expected = expected_code.pop_front();
        if (code.tag !== expected.tag || code.qp !== expected.qp || code.cost !== expected.cost ||
            code.code !== expected.code) begin
          fail($sformatf(
               "code slice %0d block %0d: mode %0d qp %0d cost %0d, expected mode %0d qp %0d cost %0d",
               expected.tag.slice,
               expected.tag.n,
               code.code.mode,
               code.qp,
               code.cost,
               expected.mode,
               expected.qp,
               expected.cost
               ));
        end

        // the slice never runs past its budget
        if (code.tag.n == '0) begin
          used_output[code.tag.slice_col] = 0;
        end
        used_output[code.tag.slice_col] += longint'(code.cost);
        limit = budget - longint'(reserve_t) - longint'(reserve_f) *
            (longint'(code.tag.nb) - longint'(code.tag.n) - 1);
        if (used_output[code.tag.slice_col] > limit) begin
          fail($sformatf(
               "slice %0d block %0d uses %0d bits, limit %0d",
               code.tag.slice,
               code.tag.n,
               used_output[code.tag.slice_col],
               limit
               ));
        end

        if (full_speed) begin
          if (full_speed_last != 0 && cycle - full_speed_last > full_speed_gap) begin
            full_speed_gap = cycle - full_speed_last;
          end
          full_speed_last = cycle;
        end
        checked++;
        last_progress = cycle;
      end
    end
    if (code.valid === 1'b1 && !code_ready) begin
      stall_cycles++;
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned             seed;
  int unsigned             valid_percent;
  int unsigned             ready_percent;
  int unsigned             reset_left;
  bit                      offer_first;
  logic        [Cands-1:0] first_offer;

  // A full stall is never followed by another, to stay inside the watchdog.
  int unsigned             last_phase = 0;

  task automatic new_phase();
    int unsigned phase;
    phase = $urandom() % 5;
    if (phase == 3 && last_phase == 3) begin
      phase = 0;
    end
    last_phase = phase;
    case (phase)
      0: begin
        valid_percent = 100;
        ready_percent = 100;
      end
      1: begin
        valid_percent = 100;
        ready_percent = 20;
      end
      2: begin
        valid_percent = 30;
        ready_percent = 100;
      end
      3: begin
        valid_percent = 100;
        ready_percent = 0;
      end
      default: begin
        valid_percent = 60;
        ready_percent = 60;
      end
    endcase
  endtask

  function automatic cand_item_t random_item();
    cand_item_t item;
    item.tag        = sch_tag_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    item.qp         = QpW'($urandom());
    item.offered    = 1'($urandom());
    item.distortion = DistW'($urandom());
    item.cost       = CostW'($urandom());
    item.code       = random_code($urandom() % Cands);
    item.recon      = random_recon();
    return item;
  endfunction

  task automatic flush();
    for (int index = 0; index < Cands; index++) begin
      source_queue[index].delete();
      held_items[index].delete();
    end
    expected_code.delete();
    expected_rec.delete();
    expected_fb.delete();
    frame_plan.delete();
  endtask

  task automatic drive_payload();
    for (int index = 0; index < Cands; index++) begin
      if (held_items[index].size() != 0) begin
        drive_code[index]  = held_items[index][0].code;
        drive_recon[index] = held_items[index][0].recon;
      end else begin
        drive_code[index]  = random_code($urandom() % Cands);
        drive_recon[index] = random_recon();
      end
    end
  endtask

  // Runs on the falling edge after the checks of the rising edge.
  task automatic drive(input logic [Cands-1:0] accepted, input logic [Cands-1:0] retired);
    // The holds move on with the clock that just ended, before any reset.
    for (int index = 0; index < Cands; index++) begin
      if (retired[index]) begin
        if (held_items[index].size() == 0) begin
          fail($sformatf("candidate %0d retired with nothing held", index));
        end else begin
          void'(held_items[index].pop_front());
        end
      end
      if (CAND_PRESENT[index] && index != CandDpcm && accepted[index]) begin
        held_items[index].push_back(drive_item[index]);
      end
      // two banks, and for the midpoint evaluator two queue entries more
      if (held_items[index].size() > ((index == CandMid || index == CandTwo) ? 4 : 2)) begin
        fail($sformatf("candidate %0d has %0d payloads held", index, held_items[index].size()));
      end
    end
    drive_payload();
    if (reset_left != 0) begin
      reset_left--;
      rst_n       = 1'b0;
      drive_valid = '0;
      if (reset_left == 0) begin
        // valid stays low for one more clock, as behind a reset register
        rst_n       = 1'b1;
        offer_first = 1'b1;
      end
      flush();
      drive_payload();
      return;
    end
    if (!full_speed && $urandom() % ResetOdds == 0) begin
      reset_left  = 1 + $urandom() % 3;
      rst_n       = 1'b0;
      drive_valid = '0;
      resets++;
      flush();
      drive_payload();
      return;
    end

    // next frame once the previous one has drained
    if (frame_plan.size() == 0 && expected_code.size() == 0 &&
        (drive_valid & CAND_PRESENT) == '0) begin
      new_frame();
    end
    while (frame_plan.size() != 0 && expected_code.size() < Lookahead) begin
      generate_block();
    end

    for (int index = 0; index < Cands; index++) begin
      if (!CAND_PRESENT[index]) begin
        drive_valid[index] = chance(50);
        drive_item[index]  = random_item();
      end else if (!drive_valid[index] || accepted[index]) begin
        if (accepted[index]) begin
          void'(source_queue[index].pop_front());
        end
        if (source_queue[index].size() != 0 && (offer_first || chance(valid_percent))) begin
          drive_valid[index] = 1'b1;
          drive_item[index]  = source_queue[index][0];
        end else begin
          drive_valid[index] = 1'b0;
          drive_item[index]  = random_item();
        end
      end
    end
    code_ready = offer_first || chance(ready_percent);
    if (offer_first) begin
      first_offer = drive_valid & CAND_PRESENT;
      first_accesses++;
    end
    offer_first = 1'b0;
  endtask

  task automatic report();
    string missing;
    missing = "";
    if (resets == 0) missing = {missing, " resets"};
    if (first_accesses < 2) missing = {missing, " first-accesses"};
    if (stall_cycles == 0) missing = {missing, " backpressure"};
    if (wide_frames == 0) missing = {missing, " 30-slice-rows"};
    if (CAND_PRESENT[CandTwo] && qualifying_blocks == 0) missing = {missing, " qualifying"};
    if (usable(CandXform) || usable(CandDpcm) || usable(CandBp)) begin
      if (edge_taken == 0) missing = {missing, " edge-taken"};
      if (edge_refused == 0) missing = {missing, " edge-refused"};
      if (last_block_edges == 0) missing = {missing, " last-block-edge"};
    end
    for (int index = 0; index < Cands; index++) begin
      for (int other = index + 1; other < Cands; other++) begin
        if (usable(
                index
            ) && usable(
                other
            ) && tie_hits[index][other] + tie_hits[other][index] == 0) begin
          missing = {missing, $sformatf(" tie-%0d-%0d", index, other)};
        end
      end
    end
    if (missing != "") begin
      fail({"stimulus too weak:", missing});
    end
    if (full_speed_gap != 4) begin
      fail($sformatf("one block every %0d clocks at full speed, expected 4", full_speed_gap));
    end
    if (rec_checked + 1 < checked || fb_checked + 1 < checked) begin
      fail($sformatf(
           "%0d rec and %0d feedback pulses for %0d blocks", rec_checked, fb_checked, checked));
    end

    $display("INFO sch_decide_tb: chosen xform %0d dpcm %0d bp %0d mid %0d two %0d",
             chosen_count[CandXform], chosen_count[CandDpcm], chosen_count[CandBp],
             chosen_count[CandMid], chosen_count[CandTwo]);
    $display("INFO sch_decide_tb: edges taken %0d refused %0d last block %0d, qualifying %0d",
             edge_taken, edge_refused, last_block_edges, qualifying_blocks);
    if (errors == 0) begin
      $display("PASS sch_decide_tb: %0d blocks, %0d frames, %0d resets, %0d stalled cycles",
               checked, frames, resets, stall_cycles);
    end else begin
      $display("FAIL sch_decide_tb: %0d errors", errors);
    end
  endtask

  initial begin
    logic [Cands-1:0] accepted;
    logic [Cands-1:0] retired;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("START sch_decide_tb: CAND_PRESENT %b SCH_HAS_BP %0d SCH_HAS_10BIT %0d seed %0d",
             CAND_PRESENT, SCH_HAS_BP, SCH_HAS_10BIT, seed);

    for (int index = 0; index < Cands; index++) begin
      chosen_count[index] = 0;
      for (int other = 0; other < Cands; other++) begin
        tie_hits[index][other] = 0;
      end
    end
    cfg.fmt     = '0;
    cfg.win     = '0;
    cfg.qpt     = '0;
    cfg.lambda  = '0;
    rst_n       = 1'b0;
    drive_valid = '0;
    code_ready  = 1'b0;
    offer_first = 1'b0;
    first_offer = '0;
    for (int index = 0; index < Cands; index++) begin
      drive_item[index] = random_item();
    end
    drive_payload();
    reset_left    = 3;
    valid_percent = 100;
    ready_percent = 100;
    full_speed    = 1'b1;

    while (checked < BLOCKS) begin
      @(posedge clk);
      accepted = drive_valid & seen_ready;
      // a retire in a clock that ends in reset empties nothing the reset keeps
      retired  = rst_n ? seen_retire : '0;
      if (first_offer != '0) begin
        // the first offer after reset is taken at once
        if ((accepted & first_offer) != first_offer) begin
          fail($sformatf(
               "first offer after reset not taken: offered %b ready %b", first_offer, seen_ready));
        end
        first_offer = '0;
      end
      check_outputs();
      if (full_speed && checked >= FullSpeedBlocks) begin
        full_speed = 1'b0;
        new_phase();
      end else if (!full_speed && cycle % PhaseCycles == 0) begin
        new_phase();
      end
      @(negedge clk);
      drive(accepted, retired);
    end

    report();
    $finish;
  end

endmodule
