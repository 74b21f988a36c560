// =============================================================================
// sch_ev_xform_chk.sv : transform evaluator checker
// =============================================================================

module sch_ev_xform_chk
  import sch_pkg::*;
  import sch_pred_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  depth10,
    input logic                  nbr_valid,
    input logic                  nbr_ready,
    input sch_tag_t              nbr_tag,
    input logic                  in_fill,
    input sch_smp_t              pred_in        [2][3],
    input logic                  flow,
    input logic                  s6_valid,
    input sch_smp_t  [     15:0] s6_src,
    input sch_smp_t  [     15:0] recon_now,
    input logic                  cand_valid,
    input logic                  cand_ready,
    input sch_tag_t              cand_tag,
    input logic      [  QpW-1:0] cand_qp,
    input logic                  cand_offered,
    input logic      [DistW-1:0] cand_distortion,
    input logic      [CostW-1:0] cand_cost,
    input sch_code_t             cand_code,
    input sch_blk_t              cand_recon
);

  localparam int CandW = $bits(
      sch_tag_t
  ) + QpW + 1 + DistW + CostW + $bits(
      sch_code_t
  ) + $bits(
      sch_blk_t
  );

  // Blocks held at once: one in the skid register, one in the input register
  // and three in the stages
  localparam int MaxInFlight = 5;
  localparam int FlightW = 4;

  // The code checks read the component fields and the header length only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic lengths_match(sch_code_t code, logic depth);
    int unsigned sum;
    for (int comp = 0; comp < 3; comp++) begin
      for (int g = 0; g < 4; g++) begin
        sum = 0;
        for (int j = 0; j < 4; j++) begin
          sum += gr_length(code.comp[comp].val[4*g+j], code.comp[comp].k[g], depth);
        end
        if (sum != int'(code.comp[comp].len[g])) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int unsigned total_cost(sch_code_t code);
    int unsigned sum;
    sum = int'(code.hdr_len);
    for (int comp = 0; comp < 3; comp++) begin
      for (int g = 0; g < 4; g++) begin
        sum += int'(code.comp[comp].len[g]);
      end
    end
    return sum;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic recon_in_range(sch_blk_t recon, logic depth);
    int top;
    top = depth ? 1023 : 255;
    for (int i = 0; i < BlockPixels; i++) begin
      if (int'(recon[i].y) > top) return 1'b0;
      if (int'(recon[i].co) > top || int'(recon[i].co) < -top) return 1'b0;
      if (int'(recon[i].cg) > top || int'(recon[i].cg) < -top) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  sch_hs_chk #(
      .WIDTH(CandW)
  ) u_cand_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cand_valid),
      .ready(cand_ready),
      .data ({cand_tag, cand_qp, cand_offered, cand_distortion, cand_cost, cand_code, cand_recon})
  );

  a_ready_known :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !$isunknown(nbr_ready))
  else $error("%m: block ready unknown");

  a_input_rate :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) in_fill |=> !in_fill [* 3])
  else $error("%m: blocks entered the stages closer than four clocks");

  // Blocks leave as candidates in the order they were taken, none lost
  sch_tag_t taken_tags[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_tags.delete();
    end else begin
      if (cand_valid && cand_ready && taken_tags.size() != 0) begin
        if (cand_tag != taken_tags[0]) begin
          $error("%m: candidate out of order or a block lost");
        end
        void'(taken_tags.pop_front());
      end
      if (nbr_valid && nbr_ready) begin
        taken_tags.push_back(nbr_tag);
      end
    end
  end

  // ===========================================================================
  // Blocks in flight
  // ===========================================================================

  logic [FlightW-1:0] in_flight;
  logic               taken;
  logic               given;

  assign taken = nbr_valid && nbr_ready;
  assign given = cand_valid && cand_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + FlightW'(taken) - FlightW'(given);
    end
  end

  a_no_candidate_without_block :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cand_valid |-> in_flight != '0)
  else $error("%m: candidate without a block");

  a_flight_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) in_flight <= FlightW'(MaxInFlight))
  else $error("%m: more than %0d blocks held", MaxInFlight);

  // ===========================================================================
  // Candidate contents
  // ===========================================================================

  // Half predictions travel in pixel form and errors one bit narrower than a
  // sample, which must lose nothing.
  logic pred_fits;
  logic error_fits;

  always_comb begin
    pred_fits = 1'b1;
    for (int h = 0; h < 2; h++) begin
      for (int comp = 0; comp < 3; comp++) begin
        pred_fits &= get_comp(set_comp('0, comp, pred_in[h][comp]), comp) == pred_in[h][comp];
      end
    end
    error_fits = 1'b1;
    for (int i = 0; i < BlockPixels; i++) begin
      sch_smp_t error;
      error = s6_src[i] - recon_now[i];
      error_fits &= error == SmpW'($signed(error[SmpW-2:0]));
    end
  end

  a_pred_fits :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) nbr_valid |-> pred_fits)
  else $error("%m: half prediction does not fit a pixel");

  a_error_fits :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) flow && s6_valid |-> error_fits)
  else $error("%m: reconstruction error does not fit its register");

  a_code_form :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cand_valid |-> cand_offered && cand_code.mode == ModeXform && cand_code.hdr_len == HdrLenW'(
      2) && !cand_code.two && cand_code.map == '0 && cand_code.offset == '0 && cand_code.pred == '0)
  else $error("%m: transform candidate malformed");

  a_lengths :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cand_valid |-> lengths_match(
      cand_code, depth10
  ))
  else $error("%m: group length differs from its codes");

  a_cost :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cand_valid |-> int'(cand_cost) == total_cost(
      cand_code
  ))
  else $error("%m: cost is not the sum of header and groups");

  a_recon_range :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cand_valid |-> recon_in_range(
      cand_recon, depth10
  ))
  else $error("%m: reconstruction out of range");

endmodule
