// =============================================================================
// sch_cand_if.sv : one mode candidate from an evaluator to the decision
// =============================================================================

interface sch_cand_if
  import sch_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // Score: one transfer per block and candidate, in block order. A candidate
  // that the block cannot use still transfers, with offered low.
  // Payload: code and recon show the oldest candidate whose score has been
  // taken and which is not yet retired, from the second clock after the later
  // of its transfer and the retire before, until its own retire. The decision
  // retires each taken candidate once, at offset 4 of its block.
  logic                  valid;
  logic                  ready;
  sch_tag_t              tag;
  logic      [  QpW-1:0] qp;
  logic                  offered;
  logic      [DistW-1:0] distortion;
  logic      [CostW-1:0] cost;
  sch_code_t             code;
  sch_blk_t              recon;
  logic                  retire;

  modport src(
      output valid,
      output tag,
      output qp,
      output offered,
      output distortion,
      output cost,
      output code,
      output recon,
      input ready,
      input retire
  );
  modport dst(
      input valid,
      input tag,
      input qp,
      input offered,
      input distortion,
      input cost,
      input code,
      input recon,
      output ready,
      output retire
  );
  modport mon(
      input valid,
      input tag,
      input qp,
      input offered,
      input distortion,
      input cost,
      input code,
      input recon,
      input ready,
      input retire
  );

endinterface
