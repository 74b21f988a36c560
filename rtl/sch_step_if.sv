// =============================================================================
// sch_step_if.sv : one coding step of a block from the coder to the mux
// =============================================================================

interface sch_step_if
  import sch_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // Four transfers per block, step 0 to 3. Step 0 carries the header chunk,
  // every step carries group "step" of each component. Bits are LSB first.
  logic                                        valid;
  logic                                        ready;
  sch_tag_t                                    tag;
  logic     [           1:0]                   step;
  logic     [HdrMaxBits-1:0]                   hdr;
  logic     [   HdrLenW-1:0]                   hdr_len;
  logic     [           2:0][GroupMaxBits-1:0] data;
  logic     [           2:0][   GroupLenW-1:0] len;

  modport src(
      output valid,
      output tag,
      output step,
      output hdr,
      output hdr_len,
      output data,
      output len,
      input ready
  );
  modport dst(
      input valid,
      input tag,
      input step,
      input hdr,
      input hdr_len,
      input data,
      input len,
      output ready
  );
  modport mon(
      input valid,
      input tag,
      input step,
      input hdr,
      input hdr_len,
      input data,
      input len,
      input ready
  );

endinterface
