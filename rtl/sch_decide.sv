// =============================================================================
// sch_decide.sv : block mode decision under the slice budget
// =============================================================================

module sch_decide
  import sch_pkg::*;
#(
    parameter bit                  SCH_HAS_10BIT = 1'b1,
    parameter bit                  SCH_HAS_BP    = 1'b1,
    parameter logic [NumModes-1:0] CAND_PRESENT  = 5'b11111
) (
    input logic           clk,
    input logic           rst_n,
          sch_cand_if.dst xform,
          sch_cand_if.dst dpcm,
          sch_cand_if.dst bp,
          sch_cand_if.dst mid,
          sch_cand_if.dst two,
          sch_cfg_if.dst  cfg,
          sch_code_if.src code,
          sch_rec_if.src  rec
);

  localparam int Cands = NumModes;
  localparam int CandXform = int'(ModeXform);
  localparam int CandDpcm = int'(ModeDpcm);
  localparam int CandBp = int'(ModeBp);
  localparam int CandMid = int'(ModeMid);
  localparam int CandTwo = int'(ModeTwo);
  localparam int ProductW = LambdaW + CostW;
  localparam int WeightW = DistW + 5;
  localparam int RoomW = BudgetW + 3;
  localparam int SliceContexts = 2 ** SliceColW;

  // The midpoint candidate is the fallback of every block and carries the
  // block's tag and rate-control QP for the whole join.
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

  // ===========================================================================
  // Candidate inputs
  // ===========================================================================

  // Inputs of absent candidates are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [Cands-1:0] in_valid;
  logic      [Cands-1:0] in_offered;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [Cands-1:0] in_ready;
  sch_tag_t              in_tag       [Cands];
  logic      [  QpW-1:0] in_qp        [Cands];
  logic      [DistW-1:0] in_distortion[Cands];
  logic      [CostW-1:0] in_cost      [Cands];
  sch_code_t             in_code      [Cands];
  sch_blk_t              in_recon     [Cands];

  assign in_valid[CandXform]      = xform.valid;
  assign in_tag[CandXform]        = xform.tag;
  assign in_qp[CandXform]         = xform.qp;
  assign in_offered[CandXform]    = xform.offered;
  assign in_distortion[CandXform] = xform.distortion;
  assign in_cost[CandXform]       = xform.cost;
  assign in_code[CandXform]       = xform.code;
  assign in_recon[CandXform]      = xform.recon;
  assign xform.ready              = in_ready[CandXform];

  assign in_valid[CandDpcm]       = dpcm.valid;
  assign in_tag[CandDpcm]         = dpcm.tag;
  assign in_qp[CandDpcm]          = dpcm.qp;
  assign in_offered[CandDpcm]     = dpcm.offered;
  assign in_distortion[CandDpcm]  = dpcm.distortion;
  assign in_cost[CandDpcm]        = dpcm.cost;
  assign in_code[CandDpcm]        = dpcm.code;
  assign in_recon[CandDpcm]       = dpcm.recon;
  assign dpcm.ready               = in_ready[CandDpcm];

  assign in_valid[CandBp]         = bp.valid;
  assign in_tag[CandBp]           = bp.tag;
  assign in_qp[CandBp]            = bp.qp;
  assign in_offered[CandBp]       = bp.offered;
  assign in_distortion[CandBp]    = bp.distortion;
  assign in_cost[CandBp]          = bp.cost;
  assign in_code[CandBp]          = bp.code;
  assign in_recon[CandBp]         = bp.recon;
  assign bp.ready                 = in_ready[CandBp];

  assign in_valid[CandMid]        = mid.valid;
  assign in_tag[CandMid]          = mid.tag;
  assign in_qp[CandMid]           = mid.qp;
  assign in_offered[CandMid]      = mid.offered;
  assign in_distortion[CandMid]   = mid.distortion;
  assign in_cost[CandMid]         = mid.cost;
  assign in_code[CandMid]         = mid.code;
  assign in_recon[CandMid]        = mid.recon;
  assign mid.ready                = in_ready[CandMid];

  assign in_valid[CandTwo]        = two.valid;
  assign in_tag[CandTwo]          = two.tag;
  assign in_qp[CandTwo]           = two.qp;
  assign in_offered[CandTwo]      = two.offered;
  assign in_distortion[CandTwo]   = two.distortion;
  assign in_cost[CandTwo]         = two.cost;
  assign in_code[CandTwo]         = two.code;
  assign in_recon[CandTwo]        = two.recon;
  assign two.ready                = in_ready[CandTwo];

  // ===========================================================================
  // Join
  // ===========================================================================

  // Each present candidate is taken into its own slot as soon as it arrives,
  // so no evaluator waits for another. The slots free together when the
  // choice is loaded into the output registers.
  logic                  release_block;
  logic      [Cands-1:0] held;
  logic      [Cands-1:0] take;
  logic      [Cands-1:0] held_offered;
  logic      [DistW-1:0] held_distortion[Cands];
  logic      [CostW-1:0] held_cost      [Cands];
  sch_code_t             held_code      [Cands];
  sch_blk_t              held_recon     [Cands];

  for (genvar index = 0; index < Cands; index++) begin : g_slot
    if (CAND_PRESENT[index]) begin : g_present
      logic                  ready_q;
      logic                  held_q;
      logic                  offered_q;
      logic      [DistW-1:0] distortion_q;
      logic      [CostW-1:0] cost_q;
      sch_code_t             code_q;
      sch_blk_t              recon_q;

      assign take[index] = in_valid[index] && ready_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          ready_q <= 1'b0;
          held_q  <= 1'b0;
        end else begin
          if (take[index]) begin
            ready_q <= 1'b0;
            held_q  <= 1'b1;
          end else if (release_block || !held_q) begin
            ready_q <= 1'b1;
            held_q  <= 1'b0;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (take[index]) begin
          offered_q    <= in_offered[index];
          distortion_q <= in_distortion[index];
          cost_q       <= in_cost[index];
          code_q       <= in_code[index];
          recon_q      <= in_recon[index];
        end
      end

      assign in_ready[index]        = ready_q;
      assign held[index]            = held_q;
      assign held_offered[index]    = offered_q;
      assign held_distortion[index] = distortion_q;
      assign held_cost[index]       = cost_q;
      assign held_code[index]       = code_q;
      assign held_recon[index]      = recon_q;

    end else begin : g_absent
      logic running_q;

      // ready stays low in reset like every other ready
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          running_q <= 1'b0;
        end else begin
          running_q <= 1'b1;
        end
      end

      assign take[index]            = 1'b0;
      assign in_ready[index]        = running_q;
      assign held[index]            = 1'b1;
      assign held_offered[index]    = 1'b0;
      assign held_distortion[index] = '0;
      assign held_cost[index]       = '0;
      assign held_code[index]       = '0;
      assign held_recon[index]      = '0;
    end
  end

  // block tag, QP and the operands that only need the tag
  sch_tag_t                 block_tag;
  logic     [      QpW-1:0] block_qp;
  logic     [  LambdaW-1:0] block_lambda;
  logic     [BlockNumW-1:0] blocks_after;
  logic     [  LambdaW-1:0] lambda_next;

  // A QP past the lambda table reads its last entry.
  always_comb begin
    lambda_next = cfg.lambda[LambdaEntries-1];
    for (int entry = 0; entry < LambdaEntries - 1; entry++) begin
      if (in_qp[CandMid] == QpW'(entry)) begin
        lambda_next = cfg.lambda[entry];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take[CandMid]) begin
      block_tag    <= in_tag[CandMid];
      block_qp     <= in_qp[CandMid];
      block_lambda <= lambda_next;
      blocks_after <= in_tag[CandMid].nb - in_tag[CandMid].n - 1'b1;
    end
  end

  // ===========================================================================
  // Multiply stage
  // ===========================================================================

  logic                       started;
  logic                       launch;
  logic                       product_valid;
  logic        [ProductW-1:0] product         [Cands];
  logic        [ BudgetW-1:0] reserve_product;
  logic signed [   RoomW-1:0] budget_room;

  assign launch = &held && !started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started       <= 1'b0;
      product_valid <= 1'b0;
    end else begin
      if (launch) begin
        started <= 1'b1;
      end else if (release_block) begin
        started <= 1'b0;
      end
      product_valid <= launch;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      for (int index = 0; index < Cands; index++) begin
        product[index] <= ProductW'(block_lambda) * ProductW'(held_cost[index]);
      end
      // R_f is below 2^8 and the block count below 2^18, so the product
      // fits the budget width.
      reserve_product <= BudgetW'(cfg.fmt.reserve_f) * BudgetW'(blocks_after);
      budget_room     <= RoomW'(cfg.fmt.budget) - RoomW'(cfg.fmt.reserve_t);
    end
  end

  // ===========================================================================
  // Slice contexts
  // ===========================================================================

  // Bits used so far per slice column. The read is made in the multiply
  // stage and the write-back on release, so a following block of the same
  // slice, which launches at least one clock after the release, reads the
  // updated count.
  logic               context_enable;
  logic [BudgetW-1:0] context_rdata;
  logic [BudgetW-1:0] used_after;

  assign context_enable = launch || release_block;

  sch_ram_sp #(
      .WIDTH(BudgetW),
      .DEPTH(SliceContexts)
  ) u_context (
      .clk  (clk),
      .en   (context_enable),
      .we   (release_block),
      .addr (block_tag.slice_col),
      .wdata(used_after),
      .rdata(context_rdata)
  );

  // ===========================================================================
  // Rule stage
  // ===========================================================================

  logic                      qualifying;
  logic        [BudgetW-1:0] used_before;
  logic signed [  RoomW-1:0] room;
  logic        [  Cands-1:0] fits_budget;
  logic        [  Cands-1:0] exact_enough;
  logic        [  Cands-1:0] allowed;
  logic        [  Cands-1:0] forced;
  logic        [WeightW-1:0] weight        [Cands];
  logic                      rule_valid;
  logic        [  Cands-1:0] allowed_q;
  logic        [WeightW-1:0] weight_q      [Cands];
  logic        [BudgetW-1:0] used_before_q;

  assign qualifying = CAND_PRESENT[CandTwo] && held_offered[CandTwo];
  assign used_before = (block_tag.n == '0) ? '0 : context_rdata;
  assign room = budget_room - RoomW'(reserve_product) - RoomW'(used_before);

  always_comb begin
    for (int index = 0; index < Cands; index++) begin
      fits_budget[index] = $signed(RoomW'(held_cost[index])) <= room;
      exact_enough[index] = !qualifying || held_distortion[index] == '0;
      allowed[index] = CAND_PRESENT[index] && held_offered[index] && fits_budget[index] &&
          exact_enough[index];
      weight[index] = {held_distortion[index], 4'b0000} + WeightW'(product[index]);
    end
    if (!SCH_HAS_BP) begin
      allowed[CandBp] = 1'b0;
    end

    // Midpoint, or two-color for a qualifying block, always fits a legal
    // slice. The checker asserts it, and forcing it here keeps the choice
    // defined even if it did not.
    forced = '0;
    if (qualifying) begin
      forced[CandTwo] = 1'b1;
    end else begin
      forced[CandMid] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rule_valid <= 1'b0;
    end else begin
      if (product_valid) begin
        rule_valid <= 1'b1;
      end else if (release_block) begin
        rule_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid) begin
      allowed_q     <= allowed | forced;
      weight_q      <= weight;
      used_before_q <= used_before;
    end
  end

  // ===========================================================================
  // Choice
  // ===========================================================================

  logic      [Cands-1:0] winner;
  logic      [CostW-1:0] chosen_cost;
  sch_code_t             chosen_code;
  sch_blk_t              chosen_recon;
  sch_mode_e             chosen_mode;
  logic      [  QpW-1:0] chosen_qp;
  logic                  code_free;
  logic                  depth10;

  // A candidate wins when no other allowed one is lighter, or as heavy and
  // earlier in the tie order.
  always_comb begin
    for (int index = 0; index < Cands; index++) begin
      winner[index] = allowed_q[index];
      for (int other = 0; other < Cands; other++) begin
        logic lighter;
        logic earlier;
        lighter = weight_q[other] < weight_q[index];
        earlier = weight_q[other] == weight_q[index] && tie_rank(other) < tie_rank(index);
        if (other != index && allowed_q[other] && (lighter || earlier)) begin
          winner[index] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    chosen_cost  = '0;
    chosen_code  = '0;
    chosen_recon = '0;
    for (int index = 0; index < Cands; index++) begin
      if (winner[index]) begin
        chosen_cost  = chosen_cost | held_cost[index];
        chosen_code  = chosen_code | held_code[index];
        chosen_recon = chosen_recon | held_recon[index];
      end
    end
  end

  assign depth10 = SCH_HAS_10BIT && cfg.fmt.depth10;

  always_comb begin
    chosen_mode = ModeMid;
    chosen_qp   = qp_max(depth10);
    if (winner[CandTwo]) begin
      chosen_mode = ModeTwo;
      chosen_qp   = '0;
    end else if (winner[CandXform]) begin
      chosen_mode = ModeXform;
      chosen_qp   = block_qp;
    end else if (winner[CandDpcm]) begin
      chosen_mode = ModeDpcm;
      chosen_qp   = block_qp;
    end else if (winner[CandBp]) begin
      chosen_mode = ModeBp;
      chosen_qp   = block_qp;
    end
  end

  assign code_free     = !code.valid || code.ready;
  assign release_block = rule_valid && code_free;
  assign used_after    = used_before_q + BudgetW'(chosen_cost);

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code.valid <= 1'b0;
      rec.valid  <= 1'b0;
    end else begin
      if (release_block) begin
        code.valid <= 1'b1;
      end else if (code.ready) begin
        code.valid <= 1'b0;
      end
      rec.valid <= release_block;
    end
  end

  always_ff @(posedge clk) begin
    if (release_block) begin
      code.tag  <= block_tag;
      code.qp   <= chosen_qp;
      code.cost <= chosen_cost;
      code.code <= chosen_code;
      rec.tag   <= block_tag;
      rec.mode  <= chosen_mode;
      rec.qp    <= chosen_qp;
      rec.pix   <= chosen_recon;
    end
  end

endmodule
