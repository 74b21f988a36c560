// =============================================================================
// sch_ingest_pkg.sv : line buffer sizes and frame geometry of ingest
// =============================================================================

package sch_ingest_pkg;

  import sch_pkg::*;

  // ---------------------------------------------------------------------------
  // Line buffer ring
  // ---------------------------------------------------------------------------
  localparam int RingWordPixels = BlockW;
  localparam int RingWordW = RingWordPixels * YccW;
  localparam int RingSlackWords = 32;
  localparam int RingDepth = 2 * MaxBlockCols + RingSlackWords;
  localparam int RingAddrW = $clog2(RingDepth);
  localparam int RingPtrW = RingAddrW + 1;
  localparam int BeatYccW = PixelsPerBeat * YccW;

  localparam int LineBeatW = $clog2(MaxFrameW / PixelsPerBeat + 1);
  localparam int LineCountW = DimW;

  localparam int BlockFifoDepth = 3;

  // ---------------------------------------------------------------------------
  // Geometry of the running frame
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LineBeatW-1:0]  line_beats_last;
    logic [LineCountW-1:0] lines_last;
  } sch_ingest_raster_t;

  typedef struct packed {
    logic [BlockColW-1:0] words;
    logic [BlockColW-1:0] words_last;
    logic [BlockRowW-1:0] pairs_last;
    logic [SliceColW-1:0] spr;
    logic [SliceColW-1:0] col_last_frame;
    logic [SliceColW-1:0] col_first;
    logic [SliceRowW-1:0] row_first;
    logic [BlockColW-1:0] blocks_full;
    logic [BlockColW-1:0] blocks_last;
    logic [BlockRowW-1:0] rows_last;
    logic [BlockNumW-1:0] nb_full;
    logic [BlockNumW-1:0] nb_last;
    logic [SliceIdxW-1:0] slice_first;
    logic [BlockColW-1:0] x0_first;
  } sch_ingest_geom_t;

  // ---------------------------------------------------------------------------
  // Block queued for the evaluators
  // ---------------------------------------------------------------------------
  typedef struct packed {
    sch_tag_t       tag;
    sch_blk_t       pix;
    logic           two;
    logic [QpW-1:0] qp;
  } sch_ingest_blk_t;

endpackage
