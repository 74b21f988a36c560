// =============================================================================
// sch_top_cover.sv : cover points of the top-level test plan
// =============================================================================

module sch_top_cover
  import sch_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    // frame memory port
    input logic      [         31:0] awaddr,
    input logic                      awvalid,
    input logic                      awready,
    input logic      [          1:0] bresp,
    input logic                      bvalid,
    input logic                      bready,
    input logic      [         31:0] araddr,
    input logic                      arvalid,
    input logic                      arready,
    input logic      [          1:0] rresp,
    input logic                      rlast,
    input logic                      rvalid,
    input logic                      rready,
    // pixel ports
    input logic      [          1:0] s_tuser,
    input logic                      s_tvalid,
    input logic                      s_tready,
    input logic      [          1:0] m_tuser,
    input logic                      m_tvalid,
    input logic                      m_tready,
    // registers and shadows
    input logic      [     DimW-1:0] reg_frame_w,
    input logic      [     DimW-1:0] reg_slice_w,
    input logic      [     DimW-1:0] enc_slice_w,
    input logic      [     DimW-1:0] enc_slice_h,
    input logic                      enc_depth10,
    input logic      [          3:0] enc_bpp,
    input logic      [         31:0] enc_fm_base,
    input logic      [SliceColW-1:0] enc_spr,
    input logic      [     DimW-1:0] enc_last_w,
    input logic                      enc_partial,
    input logic      [         31:0] dec_fm_base,
    input logic      [     DimW-1:0] dec_last_w,
    input logic                      dec_busy,
    input logic                      fmt_hold,
    // events
    input logic                      frame_start,
    input logic                      in_drop,
    input logic                      line_short,
    input logic                      line_long,
    input logic                      sof_early,
    input logic                      early_in_line,
    input logic                      cfg_refused,
    input logic                      dec_wait,
    input logic                      enc_row_held,
    input logic                      parse_overrun,
    input logic                      bp_unsupported,
    input logic                      split_write,
    input logic                      split_read,
    // reconstructed blocks
    input logic                      enc_rec_valid,
    input sch_mode_e                 enc_rec_mode,
    input logic                      dec_rec_valid,
    input sch_mode_e                 dec_rec_mode
);

  localparam int OpenW = 5;

  // ===========================================================================
  // Open bursts
  // ===========================================================================

  logic             aw_take;
  logic             b_take;
  logic             ar_take;
  logic             r_end;
  logic [OpenW-1:0] writes_open;
  logic [OpenW-1:0] reads_open;

  assign aw_take = awvalid && awready;
  assign b_take  = bvalid && bready;
  assign ar_take = arvalid && arready;
  assign r_end   = rvalid && rready && rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= '0;
      reads_open  <= '0;
    end else begin
      writes_open <= writes_open + OpenW'(aw_take) - OpenW'(b_take);
      reads_open  <= reads_open + OpenW'(ar_take) - OpenW'(r_end);
    end
  end

  // ===========================================================================
  // Lines at one beat per clock
  // ===========================================================================

  // A line counts when every beat after its first was taken on the clock
  // after the beat before it.
  logic in_take;
  logic in_line_start;
  logic in_last_take;
  logic in_steady;
  logic out_take;
  logic out_line_start;
  logic out_last_take;
  logic out_steady;
  logic in_line_steady;
  logic out_line_steady;

  assign in_take = s_tvalid && s_tready;
  assign out_take = m_tvalid && m_tready;
  assign in_line_steady = in_take && s_tuser[1] && !in_line_start && in_steady && in_last_take;
  assign out_line_steady = out_take && m_tuser[1] && !out_line_start && out_steady && out_last_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_line_start  <= 1'b1;
      in_last_take   <= 1'b0;
      in_steady      <= 1'b0;
      out_line_start <= 1'b1;
      out_last_take  <= 1'b0;
      out_steady     <= 1'b0;
    end else begin
      in_last_take  <= in_take;
      out_last_take <= out_take;
      if (in_take) begin
        in_line_start <= s_tuser[1];
        in_steady     <= in_line_start || s_tuser[0] || (in_steady && in_last_take);
      end
      if (out_take) begin
        out_line_start <= m_tuser[1];
        out_steady     <= out_line_start || m_tuser[0] || (out_steady && out_last_take);
      end
    end
  end

  // ===========================================================================
  // Smallest legal slice
  // ===========================================================================

  // A slice is the smallest legal one of its width when it is two lines high
  // or when two lines fewer would miss the reserves of the slice format.
  function automatic logic smallest(input logic [DimW-1:0] width, input logic [DimW-1:0] height,
                                    input int unsigned bpp, input int unsigned forced,
                                    input int unsigned tail);
    int unsigned blocks;
    blocks = (int'(width) >> 3) * ((int'(height) >> 1) - 1);
    return height == DimW'(2) || blocks * (16 * bpp - forced) < tail;
  endfunction

  logic rate6;
  logic rate8;
  logic rate10;

  assign rate6  = !enc_depth10 && enc_bpp == 4'd6;
  assign rate8  = !enc_depth10 && enc_bpp == 4'd8;
  assign rate10 = enc_depth10 && enc_bpp == 4'd10;

  // ===========================================================================
  // Cover points
  // ===========================================================================

  default clocking @(posedge clk);
  endclocking

  c_rate6 :
  cover property (disable iff (!rst_n) frame_start && rate6);
  c_rate8 :
  cover property (disable iff (!rst_n) frame_start && rate8);
  c_rate10 :
  cover property (disable iff (!rst_n) frame_start && rate10);

  c_one_slice_per_row :
  cover property (disable iff (!rst_n) frame_start && enc_spr == SliceColW'(1));
  c_thirty_slices_per_row :
  cover property (disable iff (!rst_n) frame_start && enc_spr == SliceColW'(30));
  c_last_slice_8 :
  cover property (disable iff (!rst_n) frame_start && enc_last_w == DimW'(8));

  c_smallest_slice_6 :
  cover property (disable iff (!rst_n) frame_start && rate6 && smallest(
      enc_slice_w, enc_slice_h, 6, 72, 495
  ));
  c_smallest_slice_8 :
  cover property (disable iff (!rst_n) frame_start && rate8 && smallest(
      enc_slice_w, enc_slice_h, 8, 99, 495
  ));
  c_smallest_slice_10 :
  cover property (disable iff (!rst_n) frame_start && rate10 && smallest(
      enc_slice_w, enc_slice_h, 10, 115, 519
  ));
  c_wide_slice_refused :
  cover property (disable iff (!rst_n) cfg_refused && reg_slice_w > reg_frame_w);

  c_split_write :
  cover property (disable iff (!rst_n) split_write);
  c_split_read :
  cover property (disable iff (!rst_n) split_read);
  c_wrap_write :
  cover property (disable iff (!rst_n) aw_take && awaddr < enc_fm_base);
  c_wrap_read :
  cover property (disable iff (!rst_n) ar_take && araddr < dec_fm_base);
  c_eight_writes_open :
  cover property (disable iff (!rst_n) writes_open == OpenW'(8));
  c_eight_reads_open :
  cover property (disable iff (!rst_n) reads_open == OpenW'(8));

  c_write_slverr :
  cover property (disable iff (!rst_n) b_take && bresp == 2'b10);
  c_write_decerr :
  cover property (disable iff (!rst_n) b_take && bresp == 2'b11);
  c_read_slverr :
  cover property (disable iff (!rst_n) rvalid && rready && rresp == 2'b10);
  c_read_decerr :
  cover property (disable iff (!rst_n) rvalid && rready && rresp == 2'b11);

  c_in_drop :
  cover property (disable iff (!rst_n) in_drop);
  c_line_short :
  cover property (disable iff (!rst_n) line_short);
  c_line_long :
  cover property (disable iff (!rst_n) line_long);
  c_sof_early :
  cover property (disable iff (!rst_n) sof_early);
  c_sof_early_in_line :
  cover property (disable iff (!rst_n) early_in_line);

  // The reset points sample the state that the first clock of a reset clears.
  c_reset_writes_open :
  cover property (!rst_n && writes_open != '0);
  c_reset_reads_open :
  cover property (!rst_n && reads_open != '0);
  c_reset_decoding :
  cover property (!rst_n && dec_busy);

  c_fmt_hold :
  cover property (disable iff (!rst_n) fmt_hold);
  c_partial_write_decoding :
  cover property (disable iff (!rst_n) aw_take && enc_partial && dec_busy);
  c_dec_wait :
  cover property (disable iff (!rst_n) dec_wait);
  c_enc_row_held :
  cover property (disable iff (!rst_n) enc_row_held);
  c_parse_overrun :
  cover property (disable iff (!rst_n) parse_overrun);
  c_last8_line_in :
  cover property (disable iff (!rst_n) in_line_steady && enc_last_w == DimW'(8));
  c_last8_line_out :
  cover property (disable iff (!rst_n) out_line_steady && dec_last_w == DimW'(8));

  c_enc_xform :
  cover property (disable iff (!rst_n) enc_rec_valid && enc_rec_mode == ModeXform);
  c_enc_dpcm :
  cover property (disable iff (!rst_n) enc_rec_valid && enc_rec_mode == ModeDpcm);
  c_enc_bp :
  cover property (disable iff (!rst_n) enc_rec_valid && enc_rec_mode == ModeBp);
  c_enc_mid :
  cover property (disable iff (!rst_n) enc_rec_valid && enc_rec_mode == ModeMid);
  c_enc_two :
  cover property (disable iff (!rst_n) enc_rec_valid && enc_rec_mode == ModeTwo);
  c_dec_xform :
  cover property (disable iff (!rst_n) dec_rec_valid && dec_rec_mode == ModeXform);
  c_dec_dpcm :
  cover property (disable iff (!rst_n) dec_rec_valid && dec_rec_mode == ModeDpcm);
  c_dec_bp :
  cover property (disable iff (!rst_n) dec_rec_valid && dec_rec_mode == ModeBp);
  c_dec_mid :
  cover property (disable iff (!rst_n) dec_rec_valid && dec_rec_mode == ModeMid);
  c_dec_two :
  cover property (disable iff (!rst_n) dec_rec_valid && dec_rec_mode == ModeTwo);
  c_bp_unsupported :
  cover property (disable iff (!rst_n) bp_unsupported);

endmodule
