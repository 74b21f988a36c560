// =============================================================================
// sch_enc_nbr_pred.sv : DPCM predictor choice from the line pair above
// =============================================================================

module sch_enc_nbr_pred
  import sch_pkg::*;
  import sch_pred_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           depth10,
    input  logic                           load,
    input  logic                           clear,
    input  logic                           left_out,
    input  logic [1:0][BlockW-1:0][YW-1:0] above_y,
    input  logic [1:0][    YW-1:0]         left_y,
    output logic                           ready,
    output logic [2:0]                     pred
);

  // ===========================================================================
  // Stage 1: every predictor's guess for every column
  // ===========================================================================

  logic [NumPredictors-1:0][BlockW-1:0][YW-1:0] guess;
  logic                                         guess_valid;

  always_ff @(posedge clk) begin
    if (load) begin
      for (int column = 0; column < BlockW; column++) begin
        sch_smp_t upper;
        sch_smp_t left;
        sch_smp_t upper_left;
        upper = SmpW'(above_y[0][column]);
        if (column > 0) begin
          left       = SmpW'(above_y[1][column-1]);
          upper_left = SmpW'(above_y[0][column-1]);
        end else if (left_out) begin
          left       = upper;
          upper_left = upper;
        end else begin
          left       = SmpW'(left_y[1]);
          upper_left = SmpW'(left_y[0]);
        end
        for (int index = 0; index < NumPredictors; index++) begin
          guess[index][column] <=
              YW'(dpcm_predict(3'(index + 1), left, upper, upper_left, 0, depth10));
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: error sums over the block's eight columns
  // ===========================================================================

  // The line pair above holds still from the load until the store clears
  // the stages, so the lower line is taken from the input again.
  logic [BlockW-1:0][YW-1:0] lower;
  assign lower = above_y[1];

  logic [NumPredictors-1:0][ChooseErrW-1:0] sum;
  logic                                     sum_valid;

  always_ff @(posedge clk) begin
    for (int index = 0; index < NumPredictors; index++) begin
      logic [ChooseErrW-1:0] total;
      logic [        YW-1:0] difference;
      total = '0;
      for (int column = 0; column < BlockW; column++) begin
        difference = guess[index][column] > lower[column] ?
            guess[index][column] - lower[column] : lower[column] - guess[index][column];
        total = total + ChooseErrW'(difference);
      end
      sum[index] <= total;
    end
  end

  // ===========================================================================
  // Valid flags
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      guess_valid <= 1'b0;
      sum_valid   <= 1'b0;
    end else begin
      guess_valid <= guess_valid || load;
      sum_valid   <= guess_valid;
    end
  end

  // pick feeds the output register of the store directly
  assign ready = sum_valid;
  assign pred  = pick_predictor(sum);

endmodule
