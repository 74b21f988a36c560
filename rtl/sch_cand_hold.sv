// =============================================================================
// sch_cand_hold.sv : payload hold behind an evaluator's output register
// =============================================================================

module sch_cand_hold #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 1,
    parameter int SCORES = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    output logic              in_ready,
    input  logic [ WIDTH-1:0] in_data,
    output logic [SCORES-1:0] score_valid,
    input  logic [SCORES-1:0] score_ready,
    output logic [ WIDTH-1:0] out_data,
    input  logic              retire
);

  // The output register (in_*) offers its scores at once. Once every score is
  // taken and the hold has room, its payload moves into the hold, and the
  // output register may load the next candidate at that edge. The hold keeps
  // the payload until the decision retires it, oldest first.
  logic [SCORES-1:0] scored;
  logic [SCORES-1:0] scored_now;
  logic              room;
  logic              move;
  logic              held;

  assign score_valid = in_valid ? ~scored : '0;
  assign scored_now  = scored | (score_valid & score_ready);
  assign move        = in_valid && &scored_now && room;
  assign in_ready    = !in_valid || move;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scored <= '0;
    end else if (move) begin
      scored <= '0;
    end else begin
      scored <= scored_now;
    end
  end

  if (DEPTH == 1) begin : g_one
    // A retire frees the register for a move in the same clock.
    assign room = !held || retire;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held <= 1'b0;
      end else if (move) begin
        held <= 1'b1;
      end else if (retire) begin
        held <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (move) begin
        out_data <= in_data;
      end
    end

  end else begin : g_queue
    /* verilator lint_off PINCONNECTEMPTY */
    sch_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (move),
        .in_ready (room),
        .in_data  (in_data),
        .out_valid(held),
        .out_ready(retire),
        .out_data (out_data),
        .count    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

endmodule
