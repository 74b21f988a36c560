// =============================================================================
// sch_dec_recon_pkg.sv : records of the reconstruction stages
// =============================================================================

package sch_dec_recon_pkg;

  import sch_pkg::*;
  import sch_pred_pkg::*;
  import sch_xform_pkg::*;

  // ---------------------------------------------------------------------------
  // Line pair above
  // ---------------------------------------------------------------------------
  localparam int WinCols = 5;
  localparam int WinPixels = WinCols * BlockW;
  localparam int WinX0 = 2 * BlockW;
  // Rounded up to a power of two, so that no address is out of range, also
  // from a random start state
  localparam int AboveWords = 2 * (1 << BlockColW);
  localparam int AboveAddrW = $clog2(AboveWords);
  localparam int LineW = BlockW * YccW;
  localparam int WinIdxW = BlockColW + 1;

  typedef sch_ycc_t [BlockW-1:0] sch_line_t;
  typedef sch_line_t [1:0] sch_column_t;
  typedef sch_ycc_t [1:0][WinPixels-1:0] sch_window_t;

  // ---------------------------------------------------------------------------
  // Stage records
  // ---------------------------------------------------------------------------
  // Format of the frame a block belongs to, taken with the block
  typedef struct packed {
    logic                 depth10;
    logic [1:0]           rate;
    logic [BlockColW-1:0] cols;
  } rc_fmt_t;

  // Levels are unmapped and shifts decoded on the take, ahead of the
  // dequantization in the block stage.
  typedef struct packed {
    sch_tag_t                          tag;
    logic [QpW-1:0]                    qp;
    sch_mode_e                         mode;
    logic                              two;
    logic [15:0]                       map;
    logic [4:0]                        offset;
    logic [2:0][ShiftW-1:0]            shift;
    sch_level_t [2:0][BlockPixels-1:0] level;
    rc_fmt_t                           fmt;
  } rc_in_t;

  typedef struct packed {
    sch_tag_t                                 tag;
    sch_mode_e                                mode;
    logic [QpW-1:0]                           block_qp;
    logic                                     bp_refused;
    logic                                     depth10;
    logic                                     left_edge;
    logic                                     above;
    logic [2:0][ShiftW-1:0]                   shift;
    sch_level_t [2:0][BlockPixels-1:0]        level;
    sch_ycc_t [BlockW:0]                      upper;
    logic [NumPredictors-1:0][ChooseErrW-1:0] error;
    sch_smp_t [2:0][1:0]                      half_pred;
    xf_ihaar_t [2:0][1:0][1:0][3:0]           haar;
    sch_blk_t                                 pix;
  } rc_pre_t;

  typedef struct packed {
    sch_tag_t                          tag;
    sch_mode_e                         mode;
    logic [QpW-1:0]                    block_qp;
    logic                              bp_refused;
    logic                              dpcm;
    logic                              depth10;
    logic                              left_edge;
    logic [2:0]                        pred;
    logic [2:0][ShiftW-1:0]            shift;
    sch_level_t [2:0][BlockPixels-1:0] level;
    sch_ycc_t [BlockW:0]               upper;
    sch_blk_t                          pix;
  } rc_blk_t;

  // One column pair of line 1, handed on from line 0 one step later
  typedef struct packed {
    logic [1:0]             pair;
    logic                   dpcm;
    logic                   depth10;
    logic                   left_edge;
    logic [2:0]             pred;
    logic [2:0][ShiftW-1:0] shift;
    sch_level_t [2:0][1:0]  level;
    sch_ycc_t [1:0]         own;
    sch_ycc_t [1:0]         upper;
  } rc_pair_t;

  typedef struct packed {
    sch_tag_t       tag;
    sch_mode_e      mode;
    logic [QpW-1:0] qp;
    logic           bp_refused;
  } rc_info_t;

endpackage
