// =============================================================================
// sch_loop_tb_pkg.sv : model access of the loop testbench
// =============================================================================

package sch_loop_tb_pkg;
  import sch_pkg::*;

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  localparam int ScenarioMixed = 0;
  localparam int ScenarioRate = 1;
  localparam int ScenarioAlternate = 2;
  localparam int ScenarioNoise = 3;
  localparam int ScenarioBudget = 4;

  // ---------------------------------------------------------------------------
  // Tag fields
  // ---------------------------------------------------------------------------
  localparam int TagSlice = 0;
  localparam int TagSliceCol = 1;
  localparam int TagSliceRow = 2;
  localparam int TagCol = 3;
  localparam int TagSliceX0 = 4;
  localparam int TagSliceBlocks = 5;
  localparam int TagRow = 6;
  localparam int TagN = 7;
  localparam int TagNb = 8;
  localparam int TagRowLast = 9;
  localparam int TagFields = 10;

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------
  import "DPI-C" function void loop_seed(input int seed);

  // Encodes frame index of the scenario and returns its block count
  import "DPI-C" function int loop_frame(
    input int frame,
    input int scenario,
    input bit has_10bit,
    input bit has_bp,
    input int present
  );

  import "DPI-C" function void loop_config(
    output int depth10,
    output int bpp,
    output int qp_init,
    output int budget,
    output int reserve_f,
    output int reserve_t,
    output int spr
  );

  import "DPI-C" function int loop_lambda(input int entry);
  import "DPI-C" function void loop_qp_entry(
    input  int entry,
    output int qp,
    output int th
  );

  // ---------------------------------------------------------------------------
  // Blocks in coding order
  // ---------------------------------------------------------------------------
  import "DPI-C" function void loop_tag(
    input  int block,
    output int fields[TagFields]
  );

  // limited is set when rule 2 refused a candidate that the other rules allow
  import "DPI-C" function void loop_block(
    input  int block,
    output int qp,
    output int pred,
    output int above_valid,
    output int mode,
    output int block_qp,
    output int qp_ahead,
    output int limited
  );

  // Pixels are packed as sch_ycc_t: Y in 9:0, Co in 20:10, Cg in 31:21
  import "DPI-C" function int loop_source(
    input int block,
    input int pixel
  );
  import "DPI-C" function bit loop_above(
    input  int block,
    input  int line,
    input  int column,
    output int value
  );
  import "DPI-C" function int loop_k_in(
    input int block,
    input int comp,
    input int group
  );
  import "DPI-C" function int loop_k_left(
    input int block,
    input int comp,
    input int group
  );

  import "DPI-C" function void loop_cand(
    input int block,
    input int mode,
    output int offered,
    output int cost,
    output longint distortion,
    output int header_bits,
    output int param,
    output int two,
    output int map
  );
  import "DPI-C" function int loop_cand_value(
    input int block,
    input int mode,
    input int comp,
    input int pixel
  );
  import "DPI-C" function int loop_cand_group(
    input int block,
    input int mode,
    input int comp,
    input int group
  );
  import "DPI-C" function int loop_cand_recon(
    input int block,
    input int mode,
    input int pixel
  );

  // ---------------------------------------------------------------------------
  // Block tag of the model's frame
  // ---------------------------------------------------------------------------
  function automatic sch_tag_t loop_block_tag(int index, int block_count);
    int       fields[TagFields];
    sch_tag_t tag;
    loop_tag(index, fields);
    tag              = '0;
    tag.slice        = SliceIdxW'(fields[TagSlice]);
    tag.slice_col    = SliceColW'(fields[TagSliceCol]);
    tag.slice_row    = SliceRowW'(fields[TagSliceRow]);
    tag.col          = BlockColW'(fields[TagCol]);
    tag.slice_x0     = BlockColW'(fields[TagSliceX0]);
    tag.slice_blocks = BlockColW'(fields[TagSliceBlocks]);
    tag.row          = BlockRowW'(fields[TagRow]);
    tag.n            = BlockNumW'(fields[TagN]);
    tag.nb           = BlockNumW'(fields[TagNb]);
    tag.seg_first    = fields[TagCol] == 0;
    tag.seg_last     = fields[TagCol] == fields[TagSliceBlocks] - 1;
    tag.slice_last   = fields[TagN] == fields[TagNb] - 1;
    tag.row_last     = fields[TagRowLast] != 0;
    tag.frame_last   = index == block_count - 1;
    return tag;
  endfunction

endpackage
