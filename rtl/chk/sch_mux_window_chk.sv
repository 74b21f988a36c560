// =============================================================================
// sch_mux_window_chk.sv : line window placement checker
// =============================================================================

module sch_mux_window_chk
  import sch_pkg::*;
  import sch_mux_pkg::*;
#(
    parameter int LINES = 8
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     open,
    input logic                                     advance,
    input logic                                     zero_mark,
    input logic [          SubCount-1:0]            port_write,
    input logic [          SubCount-1:0][SlotW-1:0] port_slot,
    input logic [          SubCount-1:0]            port_below,
    input logic [          SubCount-1:0]            port_above,
    input logic [LINES*SlotsPerLine-1:0]            filled
);

  localparam int IndexW = $clog2(LINES * SlotsPerLine);

  for (genvar p = 0; p < SubCount; p++) begin : g_port
    a_write_inside :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_write[p] |-> !port_below[p] && !port_above[p])
    else $error("%m: port %0d writes outside the window", p);

    a_write_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_write[p] |-> !filled[port_slot[p][IndexW-1:0]])
    else $error("%m: port %0d writes slot %0d twice", p, port_slot[p]);

    for (genvar q = p + 1; q < SubCount; q++) begin : g_other
      a_ports_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          port_write[p] && port_write[q] |-> port_slot[p] != port_slot[q])
      else $error("%m: ports %0d and %0d write one slot", p, q);
    end
  end

  a_open_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      open |-> !advance && !zero_mark && port_write == '0)
  else $error("%m: window opened while in use");

  a_mark_alone :
  assert property (@(posedge clk) disable iff (!rst_n) zero_mark |-> port_write == '0)
  else $error("%m: zero mark while ports write");

endmodule
