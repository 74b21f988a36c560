// =============================================================================
// sch_mux_window_chk.sv : line window placement checker
// =============================================================================

module sch_mux_window_chk
  import sch_pkg::*;
  import sch_mux_pkg::*;
#(
    parameter int LINES = 10
) (
    input logic                                                                         clk,
    input logic                                                                         rst_n,
    input logic                                                                         open,
    input logic                                                                         advance,
    input logic                                                                         zero_mark,
    input logic [             SlotW-1:0]                                                zero_slot,
    input logic [             LineW-1:0]                                                base_line,
    input logic [     $clog2(LINES)-1:0]                                                base_index,
    input logic [          SubCount-1:0][PortWords-1:0]                                 port_write,
    input logic [          SubCount-1:0][PortWords-1:0][                     SlotW-1:0] port_slot,
    input logic [          SubCount-1:0][PortWords-1:0]                                 port_below,
    input logic [          SubCount-1:0][PortWords-1:0]                                 port_above,
    input logic [LINES*SlotsPerLine-1:0]                                                filled,
    input logic [          SubCount-1:0][PortWords-1:0][$clog2(LINES*SlotsPerLine)-1:0] port_index
);

  localparam int Ports = SubCount * PortWords;

  logic [Ports-1:0]            flat_write;
  logic [Ports-1:0][SlotW-1:0] flat_slot;

  assign flat_write = port_write;
  assign flat_slot  = port_slot;

  for (genvar p = 0; p < SubCount; p++) begin : g_port
    for (genvar w = 0; w < PortWords; w++) begin : g_word
      a_write_inside :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) port_write[p][w] |-> !port_below[p][w] && !port_above[p][w])
      else $error("%m: port %0d word %0d writes outside the window", p, w);

      a_write_once :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) port_write[p][w] |-> !filled[port_index[p][w]])
      else $error("%m: port %0d word %0d writes slot %0d twice", p, w, port_slot[p][w]);
    end

    for (genvar w = 1; w < PortWords; w++) begin : g_later
      a_word_order :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) port_write[p][w] |-> port_write[p][w-1] && port_slot[p][w] > port_slot[p][w-1])
      else $error("%m: port %0d writes word %0d without the one below it", p, w);
    end
  end

  for (genvar i = 0; i < Ports; i++) begin : g_flat
    for (genvar j = i + 1; j < Ports; j++) begin : g_other
      a_ports_apart :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) flat_write[i] && flat_write[j] |-> flat_slot[i] != flat_slot[j])
      else $error("%m: writes %0d and %0d go to one slot", i, j);
    end
  end

  a_open_alone :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) open |-> !advance && !zero_mark && port_write == '0)
  else $error("%m: window opened while in use");

  a_ring_inside :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) int'(base_index) < LINES)
  else $error("%m: base line outside the ring");

  // The end line of a slice is never sent before the slice closes.
  a_mark_inside :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) zero_mark |-> slot_line(
      zero_slot
  ) - base_line < LineW'(LINES))
  else $error("%m: zero mark outside the window");

  a_mark_alone :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) zero_mark |-> port_write == '0)
  else $error("%m: zero mark while ports write");

endmodule
