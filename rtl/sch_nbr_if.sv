// =============================================================================
// sch_nbr_if.sv : source block with its neighbourhood, to one evaluator
// =============================================================================

interface sch_nbr_if
  import sch_pkg::*;
  import sch_pred_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // above holds the reconstructed line pair above the block, line 0 being P0,
  // over columns x0 - 16 to x0 + 23 of the frame. Columns outside the slice and
  // every column of block row 0 are unspecified, and each evaluator applies the
  // substitutes of the format. k already holds the row-0 default.
  logic                                valid;
  logic                                ready;
  sch_tag_t                            tag;
  sch_blk_t                            pix;
  logic                                two;
  logic      [QpW-1:0]                 qp;
  logic                                above_valid;
  sch_ycc_t  [    1:0][NbrWinCols-1:0] above;
  logic      [    2:0]                 pred;
  sch_kctx_t                           k;

  modport src(
      output valid,
      output tag,
      output pix,
      output two,
      output qp,
      output above_valid,
      output above,
      output pred,
      output k,
      input ready
  );

  modport dst(
      input valid,
      input tag,
      input pix,
      input two,
      input qp,
      input above_valid,
      input above,
      input pred,
      input k,
      output ready
  );

  modport mon(
      input valid,
      input tag,
      input pix,
      input two,
      input qp,
      input above_valid,
      input above,
      input pred,
      input k,
      input ready
  );

endinterface
