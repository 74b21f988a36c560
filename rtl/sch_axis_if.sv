// =============================================================================
// sch_axis_if.sv : AXI4-Stream pixel beat channel
// =============================================================================

interface sch_axis_if
  import sch_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic [ BeatW-1:0] tdata;
  logic [TuserW-1:0] tuser;
  logic              tvalid;
  logic              tready;

  modport src(output tdata, output tuser, output tvalid, input tready);
  modport dst(input tdata, input tuser, input tvalid, output tready);
  modport mon(input tdata, input tuser, input tvalid, input tready);

endinterface
