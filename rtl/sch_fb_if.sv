// =============================================================================
// sch_fb_if.sv : decided block fed back to the neighbourhood store
// =============================================================================

interface sch_fb_if
  import sch_pkg::*;
  import sch_pred_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // One pulse per decided block, in coding order, with no ready. qp_ahead is
  // the rate-control QP of block n + 8 of the same slice, QPT(F_n).
  logic                valid;
  sch_tag_t            tag;
  sch_blk_t            pix;
  sch_kctx_t           k;
  logic      [QpW-1:0] qp_ahead;

  modport src(output valid, output tag, output pix, output k, output qp_ahead);
  modport dst(input valid, input tag, input pix, input k, input qp_ahead);

endinterface
