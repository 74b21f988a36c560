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

  localparam int ErrorW = YW;

  // ===========================================================================
  // Stage 1: errors of every predictor and column
  // ===========================================================================

  logic [NumPredictors-1:0][BlockW-1:0][ErrorW-1:0] error;
  logic                                             error_valid;

  always_ff @(posedge clk) begin
    if (load) begin
      for (int index = 0; index < NumPredictors; index++) begin
        for (int column = 0; column < BlockW; column++) begin
          sch_smp_t upper;
          sch_smp_t left;
          sch_smp_t upper_left;
          sch_smp_t lower;
          sch_smp_t guess;
          sch_smp_t difference;
          upper = SmpW'(above_y[0][column]);
          lower = SmpW'(above_y[1][column]);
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
          guess      = dpcm_predict(3'(index + 1), left, upper, upper_left, 0, depth10);
          difference = guess - lower;
          error[index][column] <= ErrorW'(difference < 0 ? -difference : difference);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: sums over the block's eight columns
  // ===========================================================================

  logic [NumPredictors-1:0][ChooseErrW-1:0] sum;
  logic                                     sum_valid;

  always_ff @(posedge clk) begin
    for (int index = 0; index < NumPredictors; index++) begin
      logic [ChooseErrW-1:0] total;
      total = '0;
      for (int column = 0; column < BlockW; column++) begin
        total = total + ChooseErrW'(error[index][column]);
      end
      sum[index] <= total;
    end
  end

  // ===========================================================================
  // Valid flags
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      error_valid <= 1'b0;
      sum_valid   <= 1'b0;
    end else begin
      error_valid <= error_valid || load;
      sum_valid   <= error_valid;
    end
  end

  // pick feeds the output register of the store directly
  assign ready = sum_valid;
  assign pred  = pick_predictor(sum);

endmodule
