// =============================================================================
// sch_dec_parse_rate_miter.sv : original and mutant parser rate control
// =============================================================================

// Both copies start from one power-up state and share every input. The
// harness flags mark where the copies may differ: from a reset until the
// next frame start (pending), until the first look-ahead after it (dirty),
// and in the counts of slice columns not yet started since the frame start.
module sch_dec_parse_rate_miter
  import sch_pkg::*;
  import sch_pred_pkg::*;
  import sch_dec_parse_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input frame_t                                            frame,
    input sch_qpt_t    [QpTableEntries-1:0]                  qpt,
    input logic                                              frame_init,
    input logic                                              fire,
    input logic        [               1:0]                  step,
    input sch_tag_t                                          tag,
    input logic                                              group_valid,
    input logic        [               1:0]                  group_step,
    input sch_mode_e                                         group_mode,
    input logic        [               2:0][         KW-1:0] group_k,
    input level_full_t [               2:0][GroupValues-1:0] group_values,
    input logic        [     BlockColW-1:0]                  group_x,
    input logic                                              block_valid,
    input logic        [     SliceColW-1:0]                  block_col,
    input logic        [     BlockNumW-1:0]                  block_n,
    input logic        [         CostW-1:0]                  block_cost,
    input sch_kctx_t                                         ram_word
);

  localparam int Cols = 2 ** SliceColW;

  logic [    2:0][KW-1:0] gold_step_k;
  logic [    2:0][KW-1:0] gate_step_k;
  logic [QpW-1:0]         gold_block_qp;
  logic [QpW-1:0]         gate_block_qp;

  sch_dec_parse_rate u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .frame       (frame),
      .qpt         (qpt),
      .frame_init  (frame_init),
      .fire        (fire),
      .step        (step),
      .tag         (tag),
      .step_k      (gold_step_k),
      .block_qp    (gold_block_qp),
      .group_valid (group_valid),
      .group_step  (group_step),
      .group_mode  (group_mode),
      .group_k     (group_k),
      .group_values(group_values),
      .group_x     (group_x),
      .block_valid (block_valid),
      .block_col   (block_col),
      .block_n     (block_n),
      .block_cost  (block_cost)
  );

  sch_dec_parse_rate_gate u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .frame       (frame),
      .qpt         (qpt),
      .frame_init  (frame_init),
      .fire        (fire),
      .step        (step),
      .tag         (tag),
      .step_k      (gate_step_k),
      .block_qp    (gate_block_qp),
      .group_valid (group_valid),
      .group_step  (group_step),
      .group_mode  (group_mode),
      .group_k     (group_k),
      .group_values(group_values),
      .group_x     (group_x),
      .block_valid (block_valid),
      .block_col   (block_col),
      .block_n     (block_n),
      .block_cost  (block_cost)
  );

  // ===========================================================================
  // Harness flags
  // ===========================================================================

  logic            first = 1'b1;
  logic            pending = 1'b0;
  logic            dirty = 1'b0;
  logic [Cols-1:0] opened = '1;
  logic            stray = 1'b0;

  always_ff @(posedge clk) begin
    first <= 1'b0;

    if (!rst_n) begin
      pending <= 1'b1;
    end else if (frame_init) begin
      pending <= 1'b0;
    end

    if (!rst_n || pending) begin
      dirty <= 1'b1;
    end else if (u_gold.look_valid) begin
      dirty <= 1'b0;
    end

    if (pending && u_gate.look_valid && u_gate.look_col != '0) begin
      stray <= 1'b1;
    end

    if (!rst_n) begin
      opened <= '0;
    end else if (frame_init) begin
      opened <= Cols'(1);
    end else if (u_gold.look_valid && !pending && u_gold.look_first) begin
      opened[u_gold.look_col] <= 1'b1;
    end
  end

  // ===========================================================================
  // One power-up state
  // ===========================================================================

  logic same_look;
  logic same_ahead;
  logic same_left;
  logic same_rate;
  logic same_block;
  logic same_tables;
  logic same_counts;

  assign same_look = u_gold.ahead_start == u_gate.ahead_start
      && u_gold.look_valid == u_gate.look_valid && u_gold.look_col == u_gate.look_col
      && u_gold.look_first == u_gate.look_first && u_gold.look_row0 == u_gate.look_row0
      && u_gold.u_kctx.rdata == u_gate.u_kctx.rdata;
  assign same_ahead = u_gold.ahead_ready == u_gate.ahead_ready
      && u_gold.ahead_qp == u_gate.ahead_qp && u_gold.ahead_k == u_gate.ahead_k;
  assign same_left = u_gold.left_valid == u_gate.left_valid
      && u_gold.left_step == u_gate.left_step && u_gold.left_adaptive == u_gate.left_adaptive
      && u_gold.left_in == u_gate.left_in && u_gold.left_values == u_gate.left_values
      && u_gold.left_addr == u_gate.left_addr && u_gold.left_word == u_gate.left_word;
  assign same_rate = u_gold.cost_valid == u_gate.cost_valid
      && u_gold.full_valid == u_gate.full_valid && u_gold.table_valid == u_gate.table_valid
      && u_gold.cost_col == u_gate.cost_col && u_gold.cost_first == u_gate.cost_first
      && u_gold.cost_pos == u_gate.cost_pos && u_gold.cost_bits == u_gate.cost_bits
      && u_gold.full_col == u_gate.full_col && u_gold.full_pos == u_gate.full_pos
      && u_gold.full_value == u_gate.full_value && u_gold.table_col == u_gate.table_col
      && u_gold.table_pos == u_gate.table_pos && u_gold.table_index == u_gate.table_index;
  assign same_block = u_gold.block_k == u_gate.block_k && gold_block_qp == gate_block_qp
      && gold_step_k == gate_step_k;

  always_comb begin
    same_tables = 1'b1;
    same_counts = 1'b1;
    for (int c = 0; c < Cols; c++) begin
      same_tables &= u_gold.fullness[c] == u_gate.fullness[c]
          && u_gold.qp_ring[c] == u_gate.qp_ring[c];
      same_counts &= u_gold.count[c] == u_gate.count[c];
    end
  end

  always_comb begin
    if (first) begin
      assume (same_look && same_ahead && same_left && same_rate && same_block && same_tables
          && same_counts);
    end
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================

  // look-ahead ready at every step 3, in reset clocks too
  always_comb begin
    if (fire && step == 2'd3) begin
      assume (u_gold.ahead_ready);
    end
  end

  // k store port shared
  always_comb begin
    assume (!(u_gold.k_read && u_gold.k_write));
  end

  // Raster order: a block that is not the first of its slice column reads
  // the count of a column started since the frame start.
  always_comb begin
    if (u_gold.look_valid && !pending && !u_gold.look_first) begin
      assume (opened[u_gold.look_col]);
    end
  end

  // ===========================================================================
  // Outputs and invariants
  // ===========================================================================

  // Both k stores read the one free word of ram_word. The copies write alike
  // and read at once only at one address, so this is the word of one memory.
  always_comb begin
    if (u_gold.u_kctx.en && !u_gold.u_kctx.we && u_gate.u_kctx.en && !u_gate.u_kctx.we) begin
      assert (u_gold.u_kctx.addr == u_gate.u_kctx.addr);
    end
  end

  always_comb begin
    if (first) begin
      assert (!pending && !dirty && opened == '1 && !stray);
    end else begin
      assert (gold_step_k == gate_step_k);
      assert (gold_block_qp == gate_block_qp);
      assert (same_left && same_rate && same_block && same_tables);
      assert ((u_gold.u_kctx.en && u_gold.u_kctx.we) == (u_gate.u_kctx.en && u_gate.u_kctx.we));
      if (u_gold.u_kctx.en && u_gold.u_kctx.we) begin
        assert (u_gold.u_kctx.addr == u_gate.u_kctx.addr);
        assert (u_gold.u_kctx.wdata == u_gate.u_kctx.wdata);
      end
      if (pending) begin
        assert (dirty && opened == '0);
        assert (!u_gold.ahead_start && !u_gold.look_valid && !u_gold.ahead_ready);
      end else begin
        assert (u_gold.ahead_start == u_gate.ahead_start);
        assert (u_gold.look_valid == u_gate.look_valid);
        assert (u_gold.ahead_ready == u_gate.ahead_ready);
      end
      if (!pending && u_gold.look_valid) begin
        assert (same_look);
      end
      if (dirty) begin
        assert (!u_gold.ahead_ready);
      end else begin
        assert (same_ahead);
      end
      for (int c = 0; c < Cols; c++) begin
        if (opened[c]) begin
          assert (u_gold.count[c] == u_gate.count[c]);
        end
      end
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================

  // The mutant's look-ahead after a reset lands in a column other than 0,
  // and a block is started after the next frame start all the same.
  always_comb begin
    if (!first) begin
      cover (stray && !pending && fire && step == 2'd3);
    end
  end

endmodule
