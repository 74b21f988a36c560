// =============================================================================
// sch_dec_parse_rate.sv : k context and rate control of the parser
// =============================================================================

module sch_dec_parse_rate
  import sch_pkg::*;
  import sch_pred_pkg::*;
  import sch_dec_parse_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    // the frame set is shared, so each unit reads only part of it
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t                                            frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sch_qpt_t    [QpTableEntries-1:0]                  qpt,
    input  logic                                              frame_init,
    // steps
    input  logic                                              fire,
    input  logic        [               1:0]                  step,
    // the position fields of the tag are read, its flags only in part
    /* verilator lint_off UNUSEDSIGNAL */
    input  sch_tag_t                                          tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [               2:0][         KW-1:0] step_k,
    output logic        [           QpW-1:0]                  block_qp,
    // parsed groups
    input  logic                                              group_valid,
    input  logic        [               1:0]                  group_step,
    input  sch_mode_e                                         group_mode,
    input  logic        [               2:0][         KW-1:0] group_k,
    input  level_full_t [               2:0][GroupValues-1:0] group_values,
    input  logic        [     BlockColW-1:0]                  group_x,
    // finished blocks
    input  logic                                              block_valid,
    input  logic        [     SliceColW-1:0]                  block_col,
    input  logic        [     BlockNumW-1:0]                  block_n,
    input  logic        [         CostW-1:0]                  block_cost
);

  localparam int Cols = 2 ** SliceColW;
  localparam int QpDelay = 8;
  localparam int FullW = ThW;
  localparam int SumW = FullW + 2;
  localparam int IndexW = $clog2(QpTableEntries);
  localparam int KWordW = $bits(sch_kctx_t);
  localparam int KAddrW = $clog2(MaxBlockCols);
  localparam logic signed [SumW-1:0] FullLow = -SumW'(32768);
  localparam logic signed [SumW-1:0] FullHigh = SumW'(32767);

  // Position within a slice of the next block to parse: the block number
  // modulo the QP delay, and whether the delay has passed
  typedef struct packed {
    logic                       warm;
    logic [$clog2(QpDelay)-1:0] pos;
  } count_t;

  function automatic count_t count_step(count_t count);
    count_t next;
    next.pos  = count.pos + 1'b1;
    next.warm = count.warm || count.pos == '1;
    return next;
  endfunction

  function automatic sch_kctx_t default_k(logic [QpW-1:0] qp);
    sch_kctx_t k;
    for (int comp = 0; comp < 3; comp++) begin
      for (int g = 0; g < 4; g++) begin
        k[comp][g] = k_default(comp, qp);
      end
    end
    return k;
  endfunction

  // ===========================================================================
  // Storage
  // ===========================================================================

  count_t                             count        [Cols];
  logic signed [  FullW-1:0]          fullness     [Cols];
  logic        [QpDelay-1:0][QpW-1:0] qp_ring      [Cols];

  logic                               k_read;
  logic                               k_write;
  logic        [ KAddrW-1:0]          k_read_addr;
  logic        [ KAddrW-1:0]          k_write_addr;
  sch_kctx_t                          k_wdata;
  sch_kctx_t                          k_rdata;

  sch_ram_sp #(
      .WIDTH(KWordW),
      .DEPTH(1 << BlockColW)
  ) u_kctx (
      .clk  (clk),
      .en   (k_read || k_write),
      .we   (k_write),
      .addr (k_write ? k_write_addr : k_read_addr),
      .wdata(k_wdata),
      .rdata(k_rdata)
  );

  // ===========================================================================
  // Next block position
  // ===========================================================================

  // The block after the current one follows from the current tag. Every block
  // row of the frame visits the block columns 0 to FRAME_W / 8 - 1 in order,
  // so the k store is addressed by the frame's block column.
  logic                 ahead_start;
  logic                 row_end;
  logic [BlockRowW-1:0] next_row;
  logic [SliceColW-1:0] next_col;
  logic                 next_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_start <= 1'b0;
    end else begin
      ahead_start <= frame_init || (fire && step == 2'd3);
    end
  end

  always_comb begin
    row_end     = tag.seg_last && tag.slice_col == frame.spr - 1'b1;
    k_read_addr = row_end ? '0 : KAddrW'(tag.slice_x0 + tag.col + 1'b1);
    next_row    = tag.row;
    next_col    = tag.slice_col;
    if (row_end) begin
      next_row = (tag.row == frame.segments - 1'b1) ? '0 : tag.row + 1'b1;
      next_col = '0;
    end else if (tag.seg_last) begin
      next_col = tag.slice_col + 1'b1;
    end
    next_first = tag.seg_last && next_row == '0;
  end

  assign k_read = ahead_start;

  // ===========================================================================
  // QP and k of the next block
  // ===========================================================================

  logic                      look_valid;
  logic      [SliceColW-1:0] look_col;
  logic                      look_first;
  logic                      look_row0;
  count_t                    look_count;
  logic      [      QpW-1:0] look_qp;

  logic                      ahead_ready;
  logic      [      QpW-1:0] ahead_qp;
  sch_kctx_t                 ahead_k;

  always_ff @(posedge clk) begin
    if (!rst_n || frame_init) begin
      look_valid <= 1'b0;
    end else begin
      look_valid <= ahead_start;
    end
    if (ahead_start) begin
      look_col   <= next_col;
      look_first <= next_first;
      look_row0  <= next_row == '0;
    end
  end

  always_comb begin
    look_count = look_first ? '0 : count[look_col];
    look_qp    = look_count.warm ? qp_ring[look_col][look_count.pos] : frame.qp;
  end

  always_ff @(posedge clk) begin
    if (frame_init) begin
      count[0] <= count_step('0);
    end else if (look_valid) begin
      count[look_col] <= count_step(look_count);
    end
  end

  always_ff @(posedge clk) begin
    if (look_valid) begin
      ahead_qp <= look_qp;
      ahead_k  <= look_row0 ? default_k(look_qp) : k_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || frame_init) begin
      ahead_ready <= 1'b0;
    end else if (look_valid) begin
      ahead_ready <= 1'b1;
    end else if (fire && step == 2'd3) begin
      ahead_ready <= 1'b0;
    end
  end

  // ===========================================================================
  // k and QP of the running block
  // ===========================================================================

  sch_kctx_t block_k;

  always_ff @(posedge clk) begin
    if (frame_init) begin
      block_qp <= frame.qp;
      block_k  <= default_k(frame.qp);
      step_k   <= frame.k_default;
    end else if (fire) begin
      if (step == 2'd3) begin
        block_qp <= ahead_qp;
        block_k  <= ahead_k;
        for (int comp = 0; comp < 3; comp++) begin
          step_k[comp] <= ahead_k[comp][0];
        end
      end else begin
        for (int comp = 0; comp < 3; comp++) begin
          step_k[comp] <= block_k[comp][step+1'b1];
        end
      end
    end
  end

  // ===========================================================================
  // k left in the column
  // ===========================================================================

  logic                                      left_valid;
  logic        [       1:0]                  left_step;
  logic                                      left_adaptive;
  logic        [       2:0][         KW-1:0] left_in;
  level_full_t [       2:0][GroupValues-1:0] left_values;
  logic        [KAddrW-1:0]                  left_addr;
  logic        [       2:0][         KW-1:0] left_k;
  sch_kctx_t                                 left_word;

  always_ff @(posedge clk) begin
    if (!rst_n || frame_init) begin
      left_valid <= 1'b0;
    end else begin
      left_valid <= group_valid;
    end
    if (group_valid) begin
      left_step     <= group_step;
      left_adaptive <= adaptive_mode(group_mode);
      left_in       <= group_k;
      left_values   <= group_values;
      left_addr     <= KAddrW'(group_x);
    end
  end

  // The sum saturates, which leaves k at its N + 3 limit all the same
  always_comb begin
    logic [KSumW+1:0] sum;
    for (int comp = 0; comp < 3; comp++) begin
      sum = '0;
      for (int v = 0; v < GroupValues; v++) begin
        sum = sum + (KSumW + 2)'(left_values[comp][v]);
      end
      if (sum > (KSumW + 2)'({KSumW{1'b1}})) begin
        sum = (KSumW + 2)'({KSumW{1'b1}});
      end
      left_k[comp] = left_adaptive ? k_next(KSumW'(sum), frame.depth10) : left_in[comp];
    end
  end


  always_ff @(posedge clk) begin
    if (left_valid) begin
      for (int comp = 0; comp < 3; comp++) begin
        left_word[comp][left_step] <= left_k[comp];
      end
    end
  end

  always_comb begin
    k_wdata = left_word;
    for (int comp = 0; comp < 3; comp++) begin
      k_wdata[comp][3] = left_k[comp];
    end
  end

  assign k_write      = left_valid && left_step == 2'd3;
  assign k_write_addr = left_addr;

  // ===========================================================================
  // Fullness and the QP table
  // ===========================================================================

  logic                              cost_valid;
  logic        [      SliceColW-1:0] cost_col;
  logic                              cost_first;
  logic        [$clog2(QpDelay)-1:0] cost_pos;
  logic        [          CostW-1:0] cost_bits;
  logic signed [           SumW-1:0] sum;
  logic signed [          FullW-1:0] fullness_next;

  logic                              full_valid;
  logic        [      SliceColW-1:0] full_col;
  logic        [$clog2(QpDelay)-1:0] full_pos;
  logic signed [          FullW-1:0] full_value;
  logic        [         IndexW-1:0] full_index;

  logic                              table_valid;
  logic        [      SliceColW-1:0] table_col;
  logic        [$clog2(QpDelay)-1:0] table_pos;
  logic        [         IndexW-1:0] table_index;
  logic        [            QpW-1:0] table_qp;

  always_ff @(posedge clk) begin
    if (!rst_n || frame_init) begin
      cost_valid  <= 1'b0;
      full_valid  <= 1'b0;
      table_valid <= 1'b0;
    end else begin
      cost_valid  <= block_valid;
      full_valid  <= cost_valid;
      table_valid <= full_valid;
    end
  end

  // cost
  always_ff @(posedge clk) begin
    if (block_valid) begin
      cost_col   <= block_col;
      cost_first <= block_n == '0;
      cost_pos   <= block_n[$clog2(QpDelay)-1:0];
      cost_bits  <= block_cost;
    end
  end

  // fullness
  always_comb begin
    logic signed [SumW-1:0] previous;
    previous = cost_first ? $signed(SumW'(frame.tail)) :
        $signed({{(SumW - FullW) {fullness[cost_col][FullW-1]}}, fullness[cost_col]});
    sum = previous + $signed(SumW'(cost_bits)) - $signed(SumW'(frame.block_bits));
    if (sum < FullLow) begin
      fullness_next = FullLow[FullW-1:0];
    end else if (sum > FullHigh) begin
      fullness_next = FullHigh[FullW-1:0];
    end else begin
      fullness_next = sum[FullW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (cost_valid) begin
      fullness[cost_col] <= fullness_next;
      full_col           <= cost_col;
      full_pos           <= cost_pos;
      full_value         <= fullness_next;
    end
  end

  // thresholds passed
  always_comb begin
    full_index = '0;
    for (int i = 1; i < QpTableEntries; i++) begin
      full_index = full_index + IndexW'($signed(full_value) >= $signed(qpt[i].th));
    end
  end

  always_ff @(posedge clk) begin
    if (full_valid) begin
      table_col   <= full_col;
      table_pos   <= full_pos;
      table_index <= full_index;
    end
  end

  assign table_qp = qpt[table_index].qp > frame.qp_max ? frame.qp_max : qpt[table_index].qp;

  always_ff @(posedge clk) begin
    if (table_valid) begin
      qp_ring[table_col][table_pos] <= table_qp;
    end
  end

endmodule
