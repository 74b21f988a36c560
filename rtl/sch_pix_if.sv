// =============================================================================
// sch_pix_if.sv : reconstructed block from reconstruction to the output
// =============================================================================

interface sch_pix_if
  import sch_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic     valid;
  logic     ready;
  sch_tag_t tag;
  sch_blk_t pix;

  modport src(output valid, output tag, output pix, input ready);
  modport dst(input valid, input tag, input pix, output ready);
  modport mon(input valid, input tag, input pix, input ready);

endinterface
