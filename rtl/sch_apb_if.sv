// =============================================================================
// sch_apb_if.sv : APB4 configuration port
// =============================================================================

interface sch_apb_if (
    input logic clk,
    input logic rst_n
);

  localparam int AddrW = 12;
  localparam int DataW = 32;

  logic [AddrW-1:0] paddr;
  logic             psel;
  logic             penable;
  logic             pwrite;
  logic [DataW-1:0] pwdata;
  logic [      3:0] pstrb;
  logic [      2:0] pprot;
  logic             pready;
  logic [DataW-1:0] prdata;
  logic             pslverr;

  modport master(
      output paddr,
      output psel,
      output penable,
      output pwrite,
      output pwdata,
      output pstrb,
      output pprot,
      input pready,
      input prdata,
      input pslverr
  );

  modport slave(
      input paddr,
      input psel,
      input penable,
      input pwrite,
      input pwdata,
      input pstrb,
      input pprot,
      output pready,
      output prdata,
      output pslverr
  );

  modport mon(
      input paddr,
      input psel,
      input penable,
      input pwrite,
      input pwdata,
      input pstrb,
      input pprot,
      input pready,
      input prdata,
      input pslverr
  );

endinterface
