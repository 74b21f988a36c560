// =============================================================================
// sch_blk_if.sv : source block from ingest to the evaluators
// =============================================================================

interface sch_blk_if
  import sch_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic               valid;
  logic               ready;
  sch_tag_t           tag;
  sch_blk_t           pix;
  logic               two;
  logic     [QpW-1:0] qp;

  modport src(output valid, output tag, output pix, output two, output qp, input ready);
  modport dst(input valid, input tag, input pix, input two, input qp, output ready);
  modport mon(input valid, input tag, input pix, input two, input qp, input ready);

endinterface
