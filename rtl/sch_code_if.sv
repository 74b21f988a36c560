// =============================================================================
// sch_code_if.sv : chosen block code from the decision to the coder
// =============================================================================

interface sch_code_if
  import sch_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic                  valid;
  logic                  ready;
  sch_tag_t              tag;
  logic      [  QpW-1:0] qp;
  logic      [CostW-1:0] cost;
  sch_code_t             code;

  modport src(output valid, output tag, output qp, output cost, output code, input ready);
  modport dst(input valid, input tag, input qp, input cost, input code, output ready);
  modport mon(input valid, input tag, input qp, input cost, input code, input ready);

endinterface
