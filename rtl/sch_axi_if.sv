// =============================================================================
// sch_axi_if.sv : AXI4 frame memory channels, 128-bit data
// =============================================================================

interface sch_axi_if (
    input logic clk,
    input logic rst_n
);

  localparam int IdW = 4;
  localparam int AddrW = 32;
  localparam int DataW = 128;
  localparam int StrbW = DataW / 8;

  // Write address
  logic [  IdW-1:0] awid;
  logic [AddrW-1:0] awaddr;
  logic [      7:0] awlen;
  logic [      2:0] awsize;
  logic [      1:0] awburst;
  logic             awvalid;
  logic             awready;

  // Write data
  logic [DataW-1:0] wdata;
  logic [StrbW-1:0] wstrb;
  logic             wlast;
  logic             wvalid;
  logic             wready;

  // Write response
  logic [  IdW-1:0] bid;
  logic [      1:0] bresp;
  logic             bvalid;
  logic             bready;

  // Read address
  logic [  IdW-1:0] arid;
  logic [AddrW-1:0] araddr;
  logic [      7:0] arlen;
  logic [      2:0] arsize;
  logic [      1:0] arburst;
  logic             arvalid;
  logic             arready;

  // Read data
  logic [  IdW-1:0] rid;
  logic [DataW-1:0] rdata;
  logic [      1:0] rresp;
  logic             rlast;
  logic             rvalid;
  logic             rready;

  modport master(
      output awid,
      output awaddr,
      output awlen,
      output awsize,
      output awburst,
      output awvalid,
      input awready,
      output wdata,
      output wstrb,
      output wlast,
      output wvalid,
      input wready,
      input bid,
      input bresp,
      input bvalid,
      output bready,
      output arid,
      output araddr,
      output arlen,
      output arsize,
      output arburst,
      output arvalid,
      input arready,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      input rvalid,
      output rready
  );

  modport slave(
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awvalid,
      output awready,
      input wdata,
      input wstrb,
      input wlast,
      input wvalid,
      output wready,
      output bid,
      output bresp,
      output bvalid,
      input bready,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input arvalid,
      output arready,
      output rid,
      output rdata,
      output rresp,
      output rlast,
      output rvalid,
      input rready
  );

  modport mon(
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awvalid,
      input awready,
      input wdata,
      input wstrb,
      input wlast,
      input wvalid,
      input wready,
      input bid,
      input bresp,
      input bvalid,
      input bready,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input arvalid,
      input arready,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      input rvalid,
      input rready
  );

endinterface
