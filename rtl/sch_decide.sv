// =============================================================================
// sch_decide.sv : mode decision, rate control and block feedback
// =============================================================================

module sch_decide
  import sch_pkg::*;
  import sch_pred_pkg::*;
#(
    parameter bit                  SCH_HAS_10BIT = 1'b1,
    parameter bit                  SCH_HAS_BP    = 1'b1,
    parameter logic [NumModes-1:0] CAND_PRESENT  = 5'b11111,
    parameter int                  OUT_DEPTH     = 3,
    parameter int                  MP_DEPTH      = 2
) (
    input logic              clk,
    input logic              rst_n,
          sch_cand_if.dst    xform,
          sch_cand_if.dst    bp,
          sch_cand_if.dst    mid,
          sch_cand_if.dst    two,
          sch_loop_if.decide loop,
          sch_cfg_if.dst     cfg,
          sch_code_if.src    code,
          sch_rec_if.src     rec,
          sch_fb_if.src      fb
);

  localparam int Cands = NumModes;
  localparam int CandXform = int'(ModeXform);
  localparam int CandDpcm = int'(ModeDpcm);
  localparam int CandBp = int'(ModeBp);
  localparam int CandMid = int'(ModeMid);
  localparam int CandTwo = int'(ModeTwo);
  localparam int Banks = 2;
  localparam int Stages = 9;
  localparam int ProductW = LambdaW + CostW;
  localparam int WeightW = DistW + 5;
  localparam int RoomW = BudgetW + 3;
  localparam int FullW = ThW;
  localparam int Contexts = 2 ** SliceColW;
  localparam int CountW = $clog2(OUT_DEPTH + 1);

  // Scenario index: the block before chose DPCM (1) or another mode (0)
  localparam int ScOther = 0;
  localparam int ScDpcm = 1;

  if (!CAND_PRESENT[CandMid]) begin : g_bad_present
    $error("sch_decide: the midpoint candidate must be present");
  end

  // Position in the tie order: two-color, transform, DPCM, block prediction,
  // midpoint
  function automatic int unsigned tie_rank(int index);
    case (index)
      CandTwo:   return 0;
      CandXform: return 1;
      CandDpcm:  return 2;
      CandBp:    return 3;
      default:   return 4;
    endcase
  endfunction

  function automatic logic signed [FullW-1:0] clamp_full(logic signed [FullW+1:0] value);
    if (value < -(FullW + 2)'(32768)) return -FullW'(32768);
    if (value > (FullW + 2)'(32767)) return FullW'(32767);
    return FullW'(value);
  endfunction

  logic           depth10;
  logic [QpW-1:0] qp_ceiling;
  logic [    1:0] rate;
  logic [    9:0] block_budget;

  assign depth10      = SCH_HAS_10BIT && cfg.fmt.depth10;
  assign qp_ceiling   = qp_max(depth10);
  assign rate         = 2'(rate_index(depth10, cfg.fmt.bpp));
  assign block_budget = 10'(cfg.fmt.bpp) << 4;

  // k every column keeps after an adaptive code
  function automatic sch_kctx_t code_k(sch_comp_code_t [2:0] comps);
    sch_kctx_t k;
    for (int comp = 0; comp < 3; comp++) begin
      for (int group = 0; group < 4; group++) begin
        k[comp][group] = k_next(group_sum(comps[comp], group), depth10);
      end
    end
    return k;
  endfunction

  function automatic logic [QpW-1:0] qp_of_fullness(logic signed [FullW-1:0] fullness);
    logic [3:0] index;
    logic [QpW-1:0] value;
    index = '0;
    for (int entry = 1; entry < QpTableEntries; entry++) begin
      if (fullness >= cfg.qpt[entry].th) index = index + 1'b1;
    end
    value = cfg.qpt[index].qp;
    return (value > qp_ceiling) ? qp_ceiling : value;
  endfunction

  // ===========================================================================
  // Offsets
  // ===========================================================================

  // A launched block runs a fixed schedule. Offset 0 is the clock after the
  // launch, and launches are at least four clocks apart.
  logic              launch;
  logic [Stages-1:0] at;
  logic              decided_dpcm;
  logic              launch_bank;
  logic [       4:0] bank_at;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      at          <= '0;
      launch_bank <= 1'b0;
    end else begin
      at <= {at[Stages-2:0], launch};
      if (launch) begin
        launch_bank <= !launch_bank;
      end
    end
  end

  always_ff @(posedge clk) begin
    bank_at <= {bank_at[3:0], launch_bank};
  end

  // ===========================================================================
  // Candidate banks
  // ===========================================================================

  // Each candidate has two banks of its score (offered flag, distortion and
  // cost), used by alternate blocks, so that the next block's scores can
  // arrive while a block is being decided. A bank is freed at offset 4, once
  // the block's best non-DPCM candidate is copied. Code and reconstruction
  // stay in the evaluator, which shows those of the oldest candidate not yet
  // retired, and each candidate is retired at offset 4. The
  // DPCM candidate comes over the loop interface, so its slot is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [Cands-1:0] in_valid;
  logic      [Cands-1:0] in_offered;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [Cands-1:0] in_ready;
  logic      [Cands-1:0] retire;
  sch_tag_t              in_tag       [Cands];
  logic      [  QpW-1:0] in_qp        [Cands];
  logic      [DistW-1:0] in_distortion[Cands];
  logic      [CostW-1:0] in_cost      [Cands];
  sch_code_t             in_code      [Cands];
  sch_blk_t              in_recon     [Cands];

  assign in_tag[CandXform]        = xform.tag;
  assign in_qp[CandXform]         = xform.qp;
  assign in_valid[CandXform]      = xform.valid;
  assign in_offered[CandXform]    = xform.offered;
  assign in_distortion[CandXform] = xform.distortion;
  assign in_cost[CandXform]       = xform.cost;
  assign in_code[CandXform]       = xform.code;
  assign in_recon[CandXform]      = xform.recon;
  assign xform.ready              = in_ready[CandXform];
  assign xform.retire             = retire[CandXform];

  assign in_tag[CandBp]           = bp.tag;
  assign in_qp[CandBp]            = bp.qp;
  assign in_valid[CandBp]         = bp.valid;
  assign in_offered[CandBp]       = bp.offered;
  assign in_distortion[CandBp]    = bp.distortion;
  assign in_cost[CandBp]          = bp.cost;
  assign in_code[CandBp]          = bp.code;
  assign in_recon[CandBp]         = bp.recon;
  assign bp.ready                 = in_ready[CandBp];
  assign bp.retire                = retire[CandBp];
  assign mid.retire               = retire[CandMid];
  assign two.retire               = retire[CandTwo];

  // The midpoint evaluator finishes a block well before the transform does,
  // so the scores of its two candidates wait in queues of their own, and
  // their payloads in the evaluator's hold. Without them the midpoint
  // evaluator would hold the neighbourhood store's fork while both banks are
  // taken.
  typedef struct packed {
    sch_tag_t         tag;
    logic [QpW-1:0]   qp;
    logic             offered;
    logic [DistW-1:0] distortion;
    logic [CostW-1:0] cost;
  } cand_entry_t;

  cand_entry_t mid_entry;
  cand_entry_t two_entry;

  /* verilator lint_off PINCONNECTEMPTY */
  sch_fifo #(
      .WIDTH($bits(cand_entry_t)),
      .DEPTH(MP_DEPTH)
  ) u_mid_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mid.valid),
      .in_ready (mid.ready),
      .in_data  ({mid.tag, mid.qp, mid.offered, mid.distortion, mid.cost}),
      .out_valid(in_valid[CandMid]),
      .out_ready(in_ready[CandMid]),
      .out_data (mid_entry),
      .count    ()
  );

  sch_fifo #(
      .WIDTH($bits(cand_entry_t)),
      .DEPTH(MP_DEPTH)
  ) u_two_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (two.valid),
      .in_ready (two.ready),
      .in_data  ({two.tag, two.qp, two.offered, two.distortion, two.cost}),
      .out_valid(in_valid[CandTwo]),
      .out_ready(in_ready[CandTwo]),
      .out_data (two_entry),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign in_tag[CandMid]         = mid_entry.tag;
  assign in_qp[CandMid]          = mid_entry.qp;
  assign in_offered[CandMid]     = mid_entry.offered;
  assign in_distortion[CandMid]  = mid_entry.distortion;
  assign in_cost[CandMid]        = mid_entry.cost;
  assign in_code[CandMid]        = mid.code;
  assign in_recon[CandMid]       = mid.recon;

  assign in_tag[CandTwo]         = two_entry.tag;
  assign in_qp[CandTwo]          = two_entry.qp;
  assign in_offered[CandTwo]     = two_entry.offered;
  assign in_distortion[CandTwo]  = two_entry.distortion;
  assign in_cost[CandTwo]        = two_entry.cost;
  assign in_code[CandTwo]        = two.code;
  assign in_recon[CandTwo]       = two.recon;

  assign in_tag[CandDpcm]        = '0;
  assign in_qp[CandDpcm]         = '0;
  assign in_valid[CandDpcm]      = 1'b0;
  assign in_offered[CandDpcm]    = 1'b0;
  assign in_distortion[CandDpcm] = '0;
  assign in_cost[CandDpcm]       = '0;
  assign in_code[CandDpcm]       = '0;
  assign in_recon[CandDpcm]      = '0;

  logic             running;
  logic [Cands-1:0] take;
  logic [Cands-1:0] bank_ready;
  logic [Banks-1:0] bank_valid     [Cands];
  logic [Banks-1:0] bank_offered   [Cands];
  logic [DistW-1:0] bank_distortion[Cands] [Banks];
  logic [CostW-1:0] bank_cost      [Cands] [Banks];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  for (genvar index = 0; index < Cands; index++) begin : g_bank
    if (CAND_PRESENT[index] && index != CandDpcm) begin : g_present
      logic             take_bank;
      logic [Banks-1:0] valid_q;
      logic [Banks-1:0] offered_q;
      logic [DistW-1:0] distortion_q[Banks];
      logic [CostW-1:0] cost_q      [Banks];

      assign in_ready[index] = running && !valid_q[take_bank];
      assign take[index]     = in_valid[index] && in_ready[index];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          take_bank <= 1'b0;
          valid_q   <= '0;
        end else begin
          if (take[index]) begin
            take_bank <= !take_bank;
          end
          for (int bank = 0; bank < Banks; bank++) begin
            if (take[index] && take_bank == 1'(bank)) begin
              valid_q[bank] <= 1'b1;
            end else if (at[4] && bank_at[4] == 1'(bank)) begin
              valid_q[bank] <= 1'b0;
            end
          end
        end
      end

      always_ff @(posedge clk) begin
        if (take[index]) begin
          offered_q[take_bank]    <= in_offered[index];
          distortion_q[take_bank] <= in_distortion[index];
          cost_q[take_bank]       <= in_cost[index];
        end
      end

      assign bank_valid[index]   = valid_q;
      assign bank_offered[index] = offered_q;
      for (genvar bank = 0; bank < Banks; bank++) begin : g_view
        assign bank_distortion[index][bank] = distortion_q[bank];
        assign bank_cost[index][bank]       = cost_q[bank];
      end

      // The candidate of each launched block is retired at its offset 4.
      assign retire[index] = at[4];

    end else begin : g_absent
      // An absent candidate accepts and drops anything, and is never offered.
      assign in_ready[index]     = running;
      assign take[index]         = 1'b0;
      assign bank_valid[index]   = '1;
      assign bank_offered[index] = '0;
      assign retire[index]       = 1'b0;
      for (genvar bank = 0; bank < Banks; bank++) begin : g_view
        assign bank_distortion[index][bank] = '0;
        assign bank_cost[index][bank]       = '0;
      end
    end
  end

  // The transform and block-prediction scores may also arrive in the launch
  // clock, into the launch bank, which offset 0 reads. Without that, the
  // transform evaluator, whose output register fills over three clocks after
  // the retire of the block before last, would miss the launch by a clock.
  // A take can only go to the launch bank when that bank is empty, because
  // banks fill and empty in block order.
  always_comb begin
    for (int index = 0; index < Cands; index++) begin
      bank_ready[index] = bank_valid[index][launch_bank] ||
          ((index == CandXform || index == CandBp) && take[index]);
    end
  end

  // The midpoint candidate carries the block's tag, QP and lambda.
  sch_tag_t               mid_tag   [Banks];
  logic     [    QpW-1:0] mid_qp    [Banks];
  logic     [LambdaW-1:0] mid_lambda[Banks];
  logic     [LambdaW-1:0] lambda_in;
  logic                   mid_bank;

  always_comb begin
    lambda_in = cfg.lambda[LambdaEntries-1];
    for (int entry = 0; entry < LambdaEntries - 1; entry++) begin
      if (in_qp[CandMid] == QpW'(entry)) begin
        lambda_in = cfg.lambda[entry];
      end
    end
  end

  assign mid_bank = g_bank[CandMid].g_present.take_bank;

  always_ff @(posedge clk) begin
    if (take[CandMid]) begin
      mid_tag[mid_bank]    <= in_tag[CandMid];
      mid_qp[mid_bank]     <= in_qp[CandMid];
      mid_lambda[mid_bank] <= lambda_in;
    end
  end

  // ===========================================================================
  // Launch
  // ===========================================================================

  // Every block pushes one code at offset 8, so a launch needs room in the
  // code queue for itself and for every block still in flight.
  logic [CountW-1:0] out_count;
  logic [       3:0] in_flight;
  logic              spaced;
  logic              out_room;

  always_comb begin
    in_flight = '0;
    for (int stage = 0; stage < Stages; stage++) begin
      in_flight = in_flight + 4'(at[stage]);
    end
  end

  assign spaced = !(|at[2:0]);
  assign out_room = 32'(out_count) + 32'(in_flight) < OUT_DEPTH;
  assign launch = running && &bank_ready && loop.held && spaced && out_room;
  assign loop.launch = launch;

  // Block registers, held from offset 0 to 3
  sch_tag_t                 block_tag;
  logic     [      QpW-1:0] block_qp;
  logic     [  LambdaW-1:0] block_lambda;
  logic                     block_first;
  logic                     block_same_slice;
  logic     [SliceIdxW-1:0] last_slice;
  logic                     last_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else if (launch) begin
      last_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      block_tag        <= mid_tag[launch_bank];
      block_qp         <= mid_qp[launch_bank];
      block_lambda     <= mid_lambda[launch_bank];
      block_first      <= mid_tag[launch_bank].n == '0;
      block_same_slice <= last_valid && last_slice == mid_tag[launch_bank].slice;
      last_slice       <= mid_tag[launch_bank].slice;
    end
  end

  // ===========================================================================
  // Offset 0: products
  // ===========================================================================

  logic [ ProductW-1:0] product         [Cands];
  logic [  BudgetW-1:0] reserve_product;
  logic [    Cands-1:0] base_ok;
  logic                 qualifying;
  logic [BlockNumW-1:0] blocks_after;

  assign blocks_after = block_tag.nb - block_tag.n - 1'b1;

  always_ff @(posedge clk) begin
    if (at[0]) begin
      for (int index = 0; index < Cands; index++) begin
        logic exact_ok;
        logic cap_ok;
        exact_ok = !(CAND_PRESENT[CandTwo] && bank_offered[CandTwo][bank_at[0]]) ||
            bank_distortion[index][bank_at[0]] == '0;
        cap_ok = !adaptive_mode(sch_mode_e'(index)) ||
            bank_cost[index][bank_at[0]] <= CostW'(cost_cap(rate, block_qp));
        product[index] <= ProductW'(block_lambda) * ProductW'(bank_cost[index][bank_at[0]]);
        base_ok[index] <= CAND_PRESENT[index] && index != CandDpcm &&
            bank_offered[index][bank_at[0]] && exact_ok && cap_ok &&
            (index != CandBp || SCH_HAS_BP);
      end
      qualifying <= CAND_PRESENT[CandTwo] && bank_offered[CandTwo][bank_at[0]];
      // R_f is below 2^8 and the block count below 2^18, so the product fits
      reserve_product <= BudgetW'(cfg.fmt.reserve_f) * BudgetW'(blocks_after);
    end
  end

  // ===========================================================================
  // Offset 1: weights
  // ===========================================================================

  logic        [WeightW-1:0] weight    [Cands];
  logic signed [  RoomW-1:0] room_base;

  always_ff @(posedge clk) begin
    if (at[1]) begin
      for (int index = 0; index < Cands; index++) begin
        weight[index] <= {bank_distortion[index][bank_at[1]], 4'b0000} + WeightW'(product[index]);
      end
      room_base <= RoomW'(cfg.fmt.budget) - RoomW'(cfg.fmt.reserve_t) - RoomW'(reserve_product);
    end
  end

  // ===========================================================================
  // Offset 2: order and room
  // ===========================================================================

  // The bits used before this block depend on the cost chosen for the block
  // before when both are in one slice, so the room is formed for both of its
  // possible choices.
  logic [Cands-1:0] beaten_by[Cands];
  logic [BudgetW-1:0] used_before[2];
  logic signed [RoomW-1:0] room[2];
  logic [BudgetW-1:0] used_last;
  logic [CostW-1:0] other_cost_last;
  logic [BudgetW-1:0] context_used[Contexts];
  logic signed [FullW-1:0] context_full[Contexts];

  always_ff @(posedge clk) begin
    if (at[2]) begin
      for (int index = 0; index < Cands; index++) begin
        for (int other = 0; other < Cands; other++) begin
          beaten_by[index][other] <= weight[other] < weight[index] ||
              (weight[other] == weight[index] && tie_rank(other) < tie_rank(index));
        end
      end
      for (int scenario = 0; scenario < 2; scenario++) begin
        logic [BudgetW-1:0] used;
        if (block_first) begin
          used = '0;
        end else if (block_same_slice) begin
          used = used_last + BudgetW'(scenario == ScDpcm ? loop.cost : other_cost_last);
        end else begin
          used = context_used[block_tag.slice_col];
        end
        used_before[scenario] <= used;
        room[scenario] <= room_base - RoomW'(used);
      end
    end
  end

  // ===========================================================================
  // Offset 3: best non-DPCM candidate per scenario
  // ===========================================================================

  logic     [  Cands-1:0] other_win       [2];

  // Block values held from offset 4 to 7
  sch_tag_t               late_tag;
  logic     [    QpW-1:0] late_qp;
  logic     [LambdaW-1:0] late_lambda;
  logic                   late_first;
  logic                   late_same_slice;
  logic                   late_qualifying;

  always_ff @(posedge clk) begin
    if (at[3]) begin
      for (int scenario = 0; scenario < 2; scenario++) begin
        logic [Cands-1:0] allowed;
        logic [Cands-1:0] winner;
        sch_ycc_t [1:0] left;
        for (int index = 0; index < Cands; index++) begin
          allowed[index] = base_ok[index] &&
              $signed(RoomW'(bank_cost[index][bank_at[3]])) <= room[scenario];
        end
        // Midpoint, or two-color for a qualifying block, always fits a legal
        // slice. Forcing it keeps the choice defined where it would not, and
        // the checker's budget assertion then fires.
        if (qualifying) begin
          allowed[CandTwo] = 1'b1;
        end else begin
          allowed[CandMid] = 1'b1;
        end
        left = '0;
        for (int index = 0; index < Cands; index++) begin
          winner[index] = allowed[index] && (allowed & beaten_by[index]) == '0;
          if (winner[index]) begin
            left[0] = left[0] | in_recon[index][7];
            left[1] = left[1] | in_recon[index][15];
          end
        end
        other_win[scenario]   <= winner;
        loop.w_left[scenario] <= left;
      end
      late_tag        <= block_tag;
      late_qp         <= block_qp;
      late_lambda     <= block_lambda;
      late_first      <= block_first;
      late_same_slice <= block_same_slice;
      late_qualifying <= qualifying;
    end
  end

  // ===========================================================================
  // Offset 4: resolve with the decision of the block before
  // ===========================================================================

  logic        [  Cands-1:0] other_now;
  sch_mode_e                 other_mode;
  logic        [  CostW-1:0] other_cost;
  logic        [WeightW-1:0] other_weight;
  sch_kctx_t                 other_k;
  sch_blk_t                  other_recon;
  logic signed [  RoomW-1:0] room_now;

  assign other_now = other_win[decided_dpcm];

  // W of the block, selected by the decision of the block before
  sch_mode_e               w_mode;
  logic      [  CostW-1:0] w_cost;
  logic      [WeightW-1:0] w_weight;
  sch_code_t               w_code;
  sch_kctx_t               w_k;
  sch_blk_t                w_recon;

  always_comb begin
    w_mode   = ModeMid;
    w_cost   = '0;
    w_weight = '0;
    w_code   = '0;
    w_k      = '0;
    w_recon  = '0;
    for (int index = 0; index < Cands; index++) begin
      if (other_now[index]) begin
        w_mode   = sch_mode_e'(index);
        w_cost   = w_cost | bank_cost[index][bank_at[4]];
        w_weight = w_weight | weight[index];
        w_code   = w_code | in_code[index];
        w_recon  = w_recon | in_recon[index];
        if (adaptive_mode(sch_mode_e'(index))) begin
          w_k = w_k | code_k(in_code[index].comp);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (at[4]) begin
      other_mode   <= w_mode;
      other_cost   <= w_cost;
      other_weight <= w_weight;
      other_k      <= w_k;
      other_recon  <= w_recon;
      used_last    <= used_before[decided_dpcm];
      room_now     <= room[decided_dpcm];
    end
  end

  assign other_cost_last = other_cost;

  // ===========================================================================
  // Offset 6: DPCM product and fullness
  // ===========================================================================

  logic        [ProductW-1:0] dpcm_product;
  logic                       dpcm_ok;
  logic signed [   FullW-1:0] full_after   [2];
  logic signed [   FullW-1:0] full_last;

  always_ff @(posedge clk) begin
    if (at[6]) begin
      logic signed [FullW-1:0] full_before;
      dpcm_product <= ProductW'(late_lambda) * ProductW'(loop.cost);
      dpcm_ok <= loop.cost <= CostW'(cost_cap(
          rate, late_qp
      )) && $signed(
          RoomW'(loop.cost)
      ) <= room_now && (!late_qualifying || loop.distortion == '0);
      if (late_first) begin
        full_before = FullW'(cfg.fmt.reserve_t);
      end else if (late_same_slice) begin
        full_before = full_last;
      end else begin
        full_before = context_full[late_tag.slice_col];
      end
      full_after[ScDpcm] <= clamp_full(
          (FullW + 2)'(full_before) + (FullW + 2)'(loop.cost) - (FullW + 2)'(block_budget)
      );
      full_after[ScOther] <= clamp_full(
          (FullW + 2)'(full_before) + (FullW + 2)'(other_cost) - (FullW + 2)'(block_budget)
      );
    end
  end

  // ===========================================================================
  // Offset 7: decision
  // ===========================================================================

  logic     [WeightW-1:0] dpcm_weight;
  logic                   choose_dpcm;
  logic     [    QpW-1:0] qp_after    [2];
  sch_tag_t               final_tag;
  logic     [    QpW-1:0] final_qp;

  // DPCM comes after two-color and transform in the tie order and before
  // block prediction and midpoint.
  assign dpcm_weight = {loop.distortion, 4'b0000} + WeightW'(dpcm_product);
  assign choose_dpcm = dpcm_ok && (dpcm_weight < other_weight ||
      (dpcm_weight == other_weight && other_mode inside {ModeBp, ModeMid}));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop.last_dpcm <= 1'b0;
    end else if (at[7]) begin
      loop.last_dpcm <= choose_dpcm;
    end
  end

  // The evaluator's copy of the decision starts the critical path, so it
  // drives nothing here. This copy resets to the other value, which keeps
  // synthesis from merging the two. Its first use after a reset is for a
  // block whose two scenarios are the same.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided_dpcm <= 1'b1;
    end else if (at[7]) begin
      decided_dpcm <= choose_dpcm;
    end
  end

  always_ff @(posedge clk) begin
    if (at[7]) begin
      for (int scenario = 0; scenario < 2; scenario++) begin
        qp_after[scenario] <= qp_of_fullness(full_after[scenario]);
      end
      final_tag <= late_tag;
      final_qp  <= late_qp;
    end
  end

  // ===========================================================================
  // Offset 8: chosen block
  // ===========================================================================

  logic      [  CostW-1:0] chosen_cost;
  sch_blk_t                chosen_recon;
  sch_mode_e               chosen_mode;
  logic      [    QpW-1:0] chosen_qp;
  sch_kctx_t               k_left;
  logic      [BudgetW-1:0] used_after;

  assign chosen_cost  = decided_dpcm ? loop.cost : other_cost;
  assign chosen_recon = decided_dpcm ? loop.recon : other_recon;
  assign chosen_mode  = decided_dpcm ? ModeDpcm : other_mode;
  assign used_after   = used_last + BudgetW'(chosen_cost);

  always_comb begin
    case (chosen_mode)
      ModeMid: chosen_qp = qp_ceiling;
      ModeTwo: chosen_qp = '0;
      default: chosen_qp = final_qp;
    endcase
    // Midpoint and two-color codes carry no k, so such a block leaves the k it
    // was given, which the DPCM candidate of every block carries.
    if (decided_dpcm) begin
      k_left = code_k(loop.code.comp);
    end else if (adaptive_mode(other_mode)) begin
      k_left = other_k;
    end else begin
      for (int comp = 0; comp < 3; comp++) begin
        k_left[comp] = loop.code.comp[comp].k;
      end
    end
  end

  // Slice contexts, read at offsets 2 and 6 of a later block of the slice
  always_ff @(posedge clk) begin
    if (at[8]) begin
      context_used[final_tag.slice_col] <= used_after;
      context_full[final_tag.slice_col] <= full_after[decided_dpcm];
      full_last <= full_after[decided_dpcm];
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // Every launched block owns a slot of the code queue from its launch, so
  // the code of W is written into that slot at offset 4 and replaced by the
  // DPCM code at offset 8 when DPCM wins. The slot is counted at offset 8, and
  // the coder registers the head as it takes it.
  typedef struct packed {
    sch_tag_t         tag;
    logic [QpW-1:0]   qp;
    logic [CostW-1:0] cost;
    sch_code_t        code;
  } code_entry_t;

  localparam int SlotW = $clog2(OUT_DEPTH);

  code_entry_t             slot          [OUT_DEPTH];
  logic        [SlotW-1:0] stage_pointer;
  logic        [SlotW-1:0] write_pointer;
  logic        [SlotW-1:0] read_pointer;
  logic                    code_push;
  logic                    code_pop;
  logic        [  QpW-1:0] other_qp;

  function automatic logic [SlotW-1:0] next_slot(logic [SlotW-1:0] pointer);
    return pointer == SlotW'(OUT_DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  assign code_push = at[8];
  assign code_pop  = code.valid && code.ready;

  always_comb begin
    case (w_mode)
      ModeMid: other_qp = qp_ceiling;
      ModeTwo: other_qp = '0;
      default: other_qp = late_qp;
    endcase
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < OUT_DEPTH; index++) begin
      if (at[4] && stage_pointer == SlotW'(index)) begin
        slot[index].tag  <= late_tag;
        slot[index].qp   <= other_qp;
        slot[index].cost <= w_cost;
        slot[index].code <= w_code;
      end else if (code_push && decided_dpcm && write_pointer == SlotW'(index)) begin
        slot[index].qp   <= final_qp;
        slot[index].cost <= loop.cost;
        slot[index].code <= loop.code;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_pointer <= '0;
      write_pointer <= '0;
      read_pointer  <= '0;
      out_count     <= '0;
    end else begin
      if (at[4]) begin
        stage_pointer <= next_slot(stage_pointer);
      end
      if (code_push) begin
        write_pointer <= next_slot(write_pointer);
      end
      if (code_pop) begin
        read_pointer <= next_slot(read_pointer);
      end
      out_count <= out_count + CountW'(code_push) - CountW'(code_pop);
    end
  end

  assign code.valid = out_count != '0;
  assign code.tag   = slot[read_pointer].tag;
  assign code.qp    = slot[read_pointer].qp;
  assign code.cost  = slot[read_pointer].cost;
  assign code.code  = slot[read_pointer].code;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec.valid <= 1'b0;
    end else begin
      rec.valid <= at[8];
    end
  end

  // The feedback shares the registers of the rec pulse.
  assign fb.valid = rec.valid;
  assign fb.tag   = rec.tag;
  assign fb.pix   = rec.pix;

  always_ff @(posedge clk) begin
    if (at[8]) begin
      rec.tag     <= final_tag;
      rec.mode    <= chosen_mode;
      rec.qp      <= chosen_qp;
      rec.pix     <= chosen_recon;
      fb.k        <= k_left;
      fb.qp_ahead <= qp_after[decided_dpcm];
    end
  end

endmodule
