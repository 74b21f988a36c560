// =============================================================================
// sch_loop_if.sv : left-neighbour loop between DPCM evaluator and decision
// =============================================================================

interface sch_loop_if
  import sch_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // launch starts the waiting block, whose first DPCM step runs in the next
  // clock (offset 0). Offsets count from there for both ends.
  //   last_dpcm  the latest decided block chose DPCM. At offsets 4 and 5 of
  //              a block this is the decision of the block before it.
  //   w_left     column 7 (line 0, line 1) of the best non-DPCM candidate of
  //              the launched block, index 1 when the block before chose
  //              DPCM and index 0 otherwise, valid from offset 4 to 7
  //   done       result of the launched block, resolved with last_dpcm,
  //              pulses at offset 6 and holds until offset 9
  logic                       held;
  sch_tag_t                   tag;
  logic                       launch;
  logic                       last_dpcm;
  sch_ycc_t  [      1:0][1:0] w_left;
  logic                       done;
  logic      [CostW-1:0]      cost;
  logic      [DistW-1:0]      distortion;
  sch_code_t                  code;
  sch_blk_t                   recon;

  modport dpcm(
      output held,
      output tag,
      input launch,
      input last_dpcm,
      input w_left,
      output done,
      output cost,
      output distortion,
      output code,
      output recon
  );

  modport decide(
      input held,
      input tag,
      output launch,
      output last_dpcm,
      output w_left,
      input done,
      input cost,
      input distortion,
      input code,
      input recon
  );

  modport mon(
      input held,
      input tag,
      input launch,
      input last_dpcm,
      input w_left,
      input done,
      input cost,
      input distortion,
      input code,
      input recon
  );

endinterface
