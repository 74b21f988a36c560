// =============================================================================
// sch_dblk_if.sv : parsed block from the parser to reconstruction
// =============================================================================

interface sch_dblk_if
  import sch_pkg::*;
  import sch_dec_parse_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic                    valid;
  logic                    ready;
  sch_tag_t                tag;
  logic        [  QpW-1:0] qp;
  logic        [CostW-1:0] cost;
  sch_code_t               code;
  level_high_t             high;

  modport src(
      output valid,
      output tag,
      output qp,
      output cost,
      output code,
      output high,
      input ready
  );
  modport dst(input valid, input tag, input qp, input cost, input code, input high, output ready);
  modport mon(input valid, input tag, input qp, input cost, input code, input high, input ready);

endinterface
