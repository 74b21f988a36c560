// =============================================================================
// sch_rec_if.sv : reconstructed block of either direction
// =============================================================================

interface sch_rec_if
  import sch_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // One pulse per block in coding order; qp is the block QP of the format
  logic                valid;
  sch_tag_t            tag;
  sch_mode_e           mode;
  logic      [QpW-1:0] qp;
  sch_blk_t            pix;

  modport src(output valid, output tag, output mode, output qp, output pix);
  modport dst(input valid, input tag, input mode, input qp, input pix);

endinterface
