// =============================================================================
// sch_ingest_geom.sv : frame and window geometry taken at frame start
// =============================================================================

module sch_ingest_geom
  import sch_pkg::*;
  import sch_ingest_pkg::*;
(
    input  logic               clk,
    input  logic               load,
           sch_cfg_if.dst      cfg,
    output sch_ingest_raster_t raster,
    output sch_ingest_geom_t   geom
);

  // Products are cut to the widths of legal configurations. An illegal set
  // only reaches here for a refused frame, whose geometry is never used.
  localparam int ProductW = 2 * DimW;

  logic                               partial;
  logic               [SliceColW-1:0] col_first;
  logic               [SliceColW-1:0] col_span_less1;
  logic               [SliceRowW-1:0] row_first;
  logic               [SliceRowW-1:0] row_span;
  logic               [     DimW-1:0] tail_w;
  logic               [     DimW-1:0] window_w;
  logic               [     DimW-1:0] window_h;
  logic               [     DimW-1:0] width;
  logic               [     DimW-1:0] height;
  logic               [BlockColW-1:0] blocks_full;
  logic               [BlockColW-1:0] blocks_last;
  logic               [BlockRowW-1:0] slice_rows;
  logic               [BlockNumW-1:0] nb_full;
  logic               [BlockNumW-1:0] nb_last;
  logic               [SliceIdxW-1:0] slice_first;
  logic               [BlockColW-1:0] x0_first;
  sch_ingest_raster_t                 raster_next;
  sch_ingest_geom_t                   geom_next;

  // ===========================================================================
  // Window
  // ===========================================================================

  assign partial = cfg.win.partial;
  assign col_first = partial ? cfg.win.win_col0 : '0;
  assign row_first = partial ? cfg.win.win_row0 : '0;
  assign col_span_less1 = cfg.win.win_col1 - cfg.win.win_col0;
  assign row_span = cfg.win.win_row1 - cfg.win.win_row0 + 1'b1;

  // the narrow slice closes the window only when it is the frame's last column
  assign tail_w = (cfg.win.win_col1 == cfg.fmt.spr - 1'b1) ? cfg.fmt.last_w : cfg.fmt.slice_w;

  assign window_w = DimW'(ProductW'(col_span_less1) * ProductW'(cfg.fmt.slice_w) +
                         ProductW'(tail_w));
  assign window_h = DimW'(ProductW'(row_span) * ProductW'(cfg.fmt.slice_h));

  assign width = partial ? window_w : cfg.fmt.frame_w;
  assign height = partial ? window_h : cfg.fmt.frame_h;

  // ===========================================================================
  // Slices
  // ===========================================================================

  assign blocks_full = BlockColW'(cfg.fmt.slice_w >> $clog2(BlockW));
  assign blocks_last = BlockColW'(cfg.fmt.last_w >> $clog2(BlockW));
  assign slice_rows = BlockRowW'(cfg.fmt.slice_h >> 1);

  assign nb_full = BlockNumW'(ProductW'(blocks_full) * ProductW'(slice_rows));
  assign nb_last = BlockNumW'(ProductW'(blocks_last) * ProductW'(slice_rows));
  assign slice_first = SliceIdxW'(ProductW'(row_first) * ProductW'(cfg.fmt.spr) +
                                  ProductW'(col_first));
  assign x0_first = BlockColW'(ProductW'(col_first) * ProductW'(blocks_full));

  // ===========================================================================
  // Registered set
  // ===========================================================================

  always_comb begin
    raster_next.line_beats_last = LineBeatW'((width >> $clog2(PixelsPerBeat)) - 1'b1);
    raster_next.lines_last      = LineCountW'(height - 1'b1);
  end

  always_comb begin
    geom_next.words          = BlockColW'(width >> $clog2(BlockW));
    geom_next.words_last     = BlockColW'((width >> $clog2(BlockW)) - 1'b1);
    geom_next.pairs_last     = BlockRowW'((height >> 1) - 1'b1);
    geom_next.spr            = cfg.fmt.spr;
    geom_next.col_last_frame = cfg.fmt.spr - 1'b1;
    geom_next.col_first      = col_first;
    geom_next.row_first      = row_first;
    geom_next.blocks_full    = blocks_full;
    geom_next.blocks_last    = blocks_last;
    geom_next.rows_last      = slice_rows - 1'b1;
    geom_next.nb_full        = nb_full;
    geom_next.nb_last        = nb_last;
    geom_next.slice_first    = slice_first;
    geom_next.x0_first       = x0_first;
  end

  always_ff @(posedge clk) begin
    if (load) begin
      raster <= raster_next;
      geom   <= geom_next;
    end
  end

endmodule
