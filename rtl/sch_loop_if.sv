// =============================================================================
// sch_loop_if.sv : left-neighbour loop between DPCM evaluator and decision
// =============================================================================

interface sch_loop_if
  import sch_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // There is no handshake. A launch starts the block at the head of the
  // evaluator's queue, and both ends count offsets from the clock after it.
  // last_dpcm is the latest decision, which at offsets 4 and 5 of a block is
  // that of the block before. w_left holds column 7 of the block's best
  // non-DPCM candidate from offset 4 to 7, index 1 for the case that the
  // block before chose DPCM. The result holds from offset 6 until offset 6
  // of the next block, because the next block reads its cost at its offset
  // 2, and done pulses at offset 6.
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
