// =============================================================================
// sch_ev_mp_chk.sv : midpoint and two-color evaluator checker
// =============================================================================

module sch_ev_mp_chk
  import sch_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  blk_valid,
    input logic                  blk_ready,
    input sch_tag_t              blk_tag,
    input logic                  in_fill,
    input logic                  out_load,
    input logic      [      1:0] out_rate,
    input sch_blk_t              out_pix,
    input logic                  mid_valid,
    input logic                  mid_ready,
    input sch_tag_t              mid_tag,
    input logic      [  QpW-1:0] mid_qp,
    input logic                  mid_offered,
    input logic      [DistW-1:0] mid_distortion,
    input logic      [CostW-1:0] mid_cost_bits,
    input sch_code_t             mid_code,
    input sch_blk_t              mid_recon,
    input logic                  two_valid,
    input logic                  two_ready,
    input sch_tag_t              two_tag,
    input logic      [  QpW-1:0] two_qp,
    input logic                  two_offered,
    input logic      [DistW-1:0] two_distortion,
    input logic      [CostW-1:0] two_cost_bits,
    input sch_code_t             two_code,
    input sch_blk_t              two_recon
);

  localparam int CandW = $bits(
      sch_tag_t
  ) + QpW + 1 + DistW + CostW + $bits(
      sch_code_t
  ) + $bits(
      sch_blk_t
  );

  // Largest midpoint error of the format, 2^(Wc - b_c - 1), for every sample.
  function automatic logic within_bound(sch_blk_t source, sch_blk_t recon, int unsigned rate);
    int error;
    int bound;
    for (int i = 0; i < BlockPixels; i++) begin
      for (int comp = 0; comp < 3; comp++) begin
        error = int'(to_unsigned(recon[i], comp, rate == 2)) -
            int'(to_unsigned(source[i], comp, rate == 2));
        bound = 1 << (comp_width(comp, rate == 2) - mid_bits(comp, rate) - 1);
        if (error > bound || -error > bound) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // every pixel is color 0 or color 1 as the map says
  function automatic logic map_rebuilds(logic two_colors, logic [BlockPixels-1:0] map,
                                        sch_val_t color0[3], sch_val_t color1[3], sch_blk_t recon,
                                        logic depth10);
    for (int i = 0; i < BlockPixels; i++) begin
      for (int comp = 0; comp < 3; comp++) begin
        if (ValW'(to_unsigned(
                recon[i], comp, depth10
            )) != (map[i] ? color1[comp] : color0[comp])) begin
          return 1'b0;
        end
      end
    end
    return two_colors || map == '0;
  endfunction

  sch_val_t two_color0[3];
  sch_val_t two_color1[3];

  always_comb begin
    for (int comp = 0; comp < 3; comp++) begin
      two_color0[comp] = two_code.comp[comp].val[0];
      two_color1[comp] = two_code.comp[comp].val[1];
    end
  end

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  sch_hs_chk #(
      .WIDTH(CandW)
  ) u_mid_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(mid_valid),
      .ready(mid_ready),
      .data ({mid_tag, mid_qp, mid_offered, mid_distortion, mid_cost_bits, mid_code, mid_recon})
  );

  sch_hs_chk #(
      .WIDTH(CandW)
  ) u_two_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(two_valid),
      .ready(two_ready),
      .data ({two_tag, two_qp, two_offered, two_distortion, two_cost_bits, two_code, two_recon})
  );

  // ===========================================================================
  // Input rate and order
  // ===========================================================================

  a_input_rate :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) in_fill |=> !in_fill [* 3])
  else $error("%m: blocks entered the input register closer than four clocks");

  // Blocks leave as candidates in the order they were taken, none lost
  sch_tag_t taken_tags[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_tags.delete();
    end else begin
      if (mid_valid && mid_ready) begin
        if (taken_tags.size() == 0) begin
          $error("%m: candidate without a taken block");
        end else begin
          if (mid_tag != taken_tags[0]) begin
            $error("%m: candidate out of order or a block lost");
          end
          void'(taken_tags.pop_front());
        end
      end
      if (blk_valid && blk_ready) begin
        taken_tags.push_back(blk_tag);
      end
    end
  end

  // ===========================================================================
  // Lockstep
  // ===========================================================================

  a_lockstep :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) out_load |=> mid_valid && two_valid)
  else $error("%m: candidates not offered together");

  a_load_when_free :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) out_load |-> (!mid_valid || mid_ready) && (!two_valid || two_ready))
  else $error("%m: output reloaded before both were taken");

  a_same_block :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) mid_valid && two_valid |-> mid_tag == two_tag && mid_qp == two_qp)
  else $error("%m: candidates of different blocks");

  // ===========================================================================
  // Candidate contents
  // ===========================================================================

  a_mid_code :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) mid_valid |-> mid_offered && mid_code.mode == ModeMid && mid_cost_bits == CostW'(mid_cost(
      out_rate
  )))
  else $error("%m: midpoint candidate malformed");

  a_mid_bound :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) mid_valid |-> within_bound(
      out_pix, mid_recon, 32'(out_rate)
  ))
  else $error("%m: midpoint error above its bound");

  a_two_code :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) two_valid |-> two_code.mode == ModeTwo && two_distortion == '0 && two_recon == out_pix)
  else $error("%m: two-color candidate malformed");

  a_two_exact :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) two_valid && two_offered |-> map_rebuilds(
      two_code.two, two_code.map, two_color0, two_color1, two_recon, out_rate == 2'd2
  ))
  else $error("%m: two-color code does not rebuild the block");

endmodule
