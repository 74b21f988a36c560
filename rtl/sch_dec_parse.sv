// =============================================================================
// sch_dec_parse.sv : slice reader and block parser of the decoder
// =============================================================================

module sch_dec_parse
  import sch_pkg::*;
  import sch_dec_parse_pkg::*;
  import sch_pred_pkg::k_default;
#(
    parameter bit SCH_HAS_10BIT = 1'b1,
    // block prediction blocks parse alike in every build
    /* verilator lint_off UNUSEDPARAM */
    parameter bit SCH_HAS_BP    = 1'b1
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic             clk,
    input logic             rst_n,
          sch_rd_if.src     rd,
          sch_cfg_if.dst    cfg,
          sch_ctl_if.dparse ctl,
          sch_dblk_if.src   blk
);

  localparam int DivideSteps = DimW;
  localparam int DivideCountW = $clog2(DivideSteps + 1);
  localparam int BlockFifoDepth = 2;

  typedef enum logic [2:0] {
    FrameIdle,
    FrameLoad,
    FrameSetup,
    FrameInit,
    FrameRun,
    FrameDrain
  } frame_state_e;

  typedef struct packed {
    sch_tag_t         tag;
    logic [QpW-1:0]   qp;
    logic [CostW-1:0] cost;
    sch_code_t        code;
    level_high_t      high;
  } block_t;

  frame_state_e                                state;
  frame_t                                      frame;
  logic                                        frame_init;
  logic                                        frame_run;
  logic                                        fetch_idle;
  logic                                        parse_done;
  logic         [$clog2(BlockFifoDepth+1)-1:0] block_count;

  // ===========================================================================
  // Frame start and constants
  // ===========================================================================

  logic                                        depth10;
  logic         [            DivideCountW-1:0] divide_left;
  logic         [                    DimW-1:0] dividend;
  logic         [                    DimW-1:0] remainder;
  logic         [                      DimW:0] remainder_shifted;
  logic         [               SliceRowW-1:0] quotient;

  assign depth10 = SCH_HAS_10BIT && cfg.fmt.depth10;
  assign ctl.dec_frame_start = state == FrameIdle && ctl.dec_start_allow && fetch_idle
                               && block_count == '0 && rst_n;
  assign frame_init = state == FrameInit;
  assign frame_run = state == FrameRun || state == FrameDrain;
  assign remainder_shifted = {remainder, dividend[DimW-1]};

  function automatic logic [WindowShiftW-1:0] window_shift(logic [SliceColW-1:0] spr);
    if (spr <= 5'd1) return 3'd0;
    if (spr <= 5'd2) return 3'd1;
    if (spr <= 5'd4) return 3'd2;
    if (spr <= 5'd8) return 3'd3;
    if (spr <= 5'd16) return 3'd4;
    return 3'd5;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= FrameIdle;
      frame       <= '0;
      divide_left <= '0;
      dividend    <= '0;
      remainder   <= '0;
      quotient    <= '0;
    end else begin
      case (state)
        FrameIdle: begin
          if (ctl.dec_frame_start) begin
            state <= FrameLoad;
          end
        end
        FrameLoad: begin
          state       <= FrameSetup;
          divide_left <= DivideCountW'(DivideSteps);
          dividend    <= cfg.fmt.frame_h;
          remainder   <= '0;
          quotient    <= '0;
        end
        FrameSetup: begin
          frame.depth10      <= depth10;
          frame.rate         <= 2'(rate_index(depth10, cfg.fmt.bpp));
          frame.spr          <= cfg.fmt.spr;
          frame.blocks_full  <= BlockColW'(cfg.fmt.slice_w >> 3);
          frame.blocks_last  <= BlockColW'(cfg.fmt.last_w >> 3);
          frame.segments     <= BlockRowW'(cfg.fmt.slice_h >> 1);
          frame.nb_full      <= BlockNumW'(cfg.fmt.slice_w >> 3) * BlockNumW'(cfg.fmt.slice_h >> 1);
          frame.nb_last      <= BlockNumW'(cfg.fmt.last_w >> 3) * BlockNumW'(cfg.fmt.slice_h >> 1);
          frame.budget       <= cfg.fmt.budget;
          frame.slice_beats  <= cfg.fmt.slice_beats;
          frame.window_shift <= window_shift(cfg.fmt.spr);
          frame.group_max    <= GroupLenW'(comp_max_step(depth10));
          frame.fresh_grant  <= slot_grant(1'b1, {3{2'd2}}, slots_available(cfg.fmt.budget));
          frame.qp           <= cfg.fmt.qp_init;
          frame.qp_max       <= qp_max(depth10);
          frame.tail         <= cfg.fmt.reserve_t;
          frame.block_bits   <= {cfg.fmt.bpp, 4'd0};
          for (int comp = 0; comp < 3; comp++) begin
            frame.k_default[comp] <= k_default(comp, cfg.fmt.qp_init);
          end

          // slice rows by restoring division
          if (divide_left != '0) begin
            divide_left <= divide_left - 1'b1;
            dividend    <= dividend << 1;
            if (remainder_shifted >= {1'b0, cfg.fmt.slice_h}) begin
              remainder <= DimW'(remainder_shifted - {1'b0, cfg.fmt.slice_h});
              quotient  <= {quotient[SliceRowW-2:0], 1'b1};
            end else begin
              remainder <= DimW'(remainder_shifted);
              quotient  <= {quotient[SliceRowW-2:0], 1'b0};
            end
          end else begin
            frame.slice_rows <= quotient;
            state            <= FrameInit;
          end
        end
        FrameInit: state <= FrameRun;
        FrameRun: begin
          if (parse_done) begin
            state <= FrameDrain;
          end
        end
        default: begin
          // The row end of the last slice row can still wait for room in
          // the command queue, so the frame ends with the fetch idle.
          if (block_count == '0 && fetch_idle) begin
            state <= FrameIdle;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Units
  // ===========================================================================

  logic                                          write_valid;
  logic                                          write_full;
  logic                                          write_take;
  logic     [      SliceColW-1:0]                write_col;
  logic     [    BufferAddrW-1:0]                write_line;
  logic     [          LineW-1:0]                write_data;
  logic     [                2:0][SliceColW-1:0] query_col;
  logic     [                2:0][ LinePtrW-1:0] query_landed;
  logic     [      SliceColW-1:0]                base_col;
  logic     [      SliceRowW-1:0]                base_row;
  logic                                          base_valid;
  logic     [       LinePtrW-1:0]                base_line;
  logic                                          consumer_valid;
  logic     [      SliceColW-1:0]                consumer_col;
  logic     [       LinePtrW-1:0]                consumer_line;
  logic                                          slice_end;
  logic     [      SliceColW-1:0]                slice_end_col;
  logic     [      SliceRowW-1:0]                slice_end_row;

  logic                                          load_valid;
  logic     [                1:0]                load_buffer;
  logic     [      SliceColW-1:0]                load_col;
  logic     [       LinePtrW-1:0]                load_line;
  logic     [      LineByteW-1:0]                load_drop;
  logic                                          release_valid;
  logic                                          release_keep;
  logic     [     SlotCountW-1:0]                consume;
  logic     [          HeadW-1:0]                head;
  logic     [LookaheadCountW-1:0]                head_bytes;

  logic                                          advance;
  logic     [                1:0]                step;
  sch_tag_t                                      tag;
  logic                                          segment_end;
  logic     [      SliceColW-1:0]                col;
  logic     [      BlockRowW-1:0]                seg_row;
  logic     [      SliceRowW-1:0]                slice_row;
  logic                                          next_exists;
  logic                                          next_switch;
  logic     [      SliceColW-1:0]                next_col;
  logic                                          next_fresh;
  logic     [      SliceRowW-1:0]                next_slice_row;
  logic                                          later_exists;
  logic     [      SliceColW-1:0]                later_col;
  logic                                          later_fresh;
  logic     [      SliceRowW-1:0]                later_slice_row;

  block_t                                        block_in;
  block_t                                        block_out;
  logic                                          block_valid;
  logic                                          block_ready;

  sch_dec_parse_fetch u_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd            (rd),
      .frame         (frame),
      .frame_init    (frame_init),
      .frame_run     (frame_run),
      .idle          (fetch_idle),
      .write_valid   (write_valid),
      .write_full    (write_full),
      .write_take    (write_take),
      .write_col     (write_col),
      .write_line    (write_line),
      .write_data    (write_data),
      .query_col     (query_col),
      .query_landed  (query_landed),
      .base_col      (base_col),
      .base_row      (base_row),
      .base_valid    (base_valid),
      .base_line     (base_line),
      .consumer_valid(consumer_valid),
      .consumer_col  (consumer_col),
      .consumer_line (consumer_line),
      .slice_end     (slice_end),
      .slice_end_col (slice_end_col),
      .slice_end_row (slice_end_row)
  );

  sch_dec_parse_buffer u_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .window_shift (frame.window_shift),
      .write_valid  (write_valid),
      .write_full   (write_full),
      .write_take   (write_take),
      .write_col    (write_col),
      .write_line   (write_line),
      .write_data   (write_data),
      .load_valid   (load_valid),
      .load_buffer  (load_buffer),
      .load_col     (load_col),
      .load_line    (load_line),
      .load_drop    (load_drop),
      .release_valid(release_valid),
      .release_keep (release_keep),
      .consume      (consume),
      .query_col    (query_col),
      .landed       (query_landed),
      .head         (head),
      .head_bytes   (head_bytes)
  );

  sch_dec_parse_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame          (frame),
      .frame_init     (frame_init),
      .advance        (advance),
      .step           (step),
      .tag            (tag),
      .segment_end    (segment_end),
      .col            (col),
      .seg_row        (seg_row),
      .slice_row      (slice_row),
      .next_exists    (next_exists),
      .next_switch    (next_switch),
      .next_col       (next_col),
      .next_fresh     (next_fresh),
      .next_slice_row (next_slice_row),
      .later_exists   (later_exists),
      .later_col      (later_col),
      .later_fresh    (later_fresh),
      .later_slice_row(later_slice_row)
  );

  sch_dec_parse_demux u_demux (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame          (frame),
      .qpt            (cfg.qpt),
      .frame_init     (frame_init),
      .parse_done     (parse_done),
      .advance        (advance),
      .step           (step),
      .tag            (tag),
      .segment_end    (segment_end),
      .col            (col),
      .seg_row        (seg_row),
      .slice_row      (slice_row),
      .next_exists    (next_exists),
      .next_switch    (next_switch),
      .next_col       (next_col),
      .next_fresh     (next_fresh),
      .next_slice_row (next_slice_row),
      .later_exists   (later_exists),
      .later_col      (later_col),
      .later_fresh    (later_fresh),
      .later_slice_row(later_slice_row),
      .load_valid     (load_valid),
      .load_buffer    (load_buffer),
      .load_col       (load_col),
      .load_line      (load_line),
      .load_drop      (load_drop),
      .release_valid  (release_valid),
      .release_keep   (release_keep),
      .consume        (consume),
      .head           (head),
      .head_bytes     (head_bytes),
      .base_col       (base_col),
      .base_row       (base_row),
      .base_valid     (base_valid),
      .base_line      (base_line),
      .consumer_valid (consumer_valid),
      .consumer_col   (consumer_col),
      .consumer_line  (consumer_line),
      .slice_end      (slice_end),
      .slice_end_col  (slice_end_col),
      .slice_end_row  (slice_end_row),
      .block_valid    (block_valid),
      .block_ready    (block_ready),
      .block_tag      (block_in.tag),
      .block_qp       (block_in.qp),
      .block_cost     (block_in.cost),
      .block_code     (block_in.code),
      .block_high     (block_in.high),
      .overrun_pulse  (ctl.parse_overrun)
  );

  // ===========================================================================
  // Block output
  // ===========================================================================

  sch_fifo #(
      .WIDTH($bits(block_t)),
      .DEPTH(BlockFifoDepth)
  ) u_blocks (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (block_valid),
      .in_ready (block_ready),
      .in_data  (block_in),
      .out_valid(blk.valid),
      .out_ready(blk.ready),
      .out_data (block_out),
      .count    (block_count)
  );

  assign blk.tag  = block_out.tag;
  assign blk.qp   = block_out.qp;
  assign blk.cost = block_out.cost;
  assign blk.code = block_out.code;
  assign blk.high = block_out.high;

endmodule
