// =============================================================================
// sch_ingest.sv : pixel input, line buffer and block reader
// =============================================================================

module sch_ingest
  import sch_pkg::*;
  import sch_ingest_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1
) (
    input logic             clk,
    input logic             rst_n,
          sch_axis_if.dst   s_axis,
          sch_ctl_if.ingest ctl,
          sch_cfg_if.dst    cfg,
          sch_blk_if.src    blk
);

  sch_ingest_raster_t                 raster;
  sch_ingest_geom_t                   geom;
  logic                               geom_load;
  logic                               frame_start;
  logic                               reader_start;
  logic                               reader_busy;
  logic                               beat_valid;
  logic               [    BeatW-1:0] beat_data;
  logic                               stall;
  logic                               depth10;
  logic                               read_enable;
  logic               [RingAddrW-1:0] read_addr;
  logic                               read_slot;
  logic               [RingWordW-1:0] read_data;
  logic               [ RingPtrW-1:0] free_ptr;
  logic               [ RingPtrW-1:0] write_ptr;
  logic                               blocks_busy;

  assign depth10 = SCH_HAS_10BIT && cfg.fmt.depth10;

  // ===========================================================================
  // Framing
  // ===========================================================================

  sch_ingest_frame u_frame (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_axis     (s_axis),
      .ctl        (ctl),
      .partial    (cfg.win.partial),
      .raster     (raster),
      .reader_busy(reader_busy),
      .stall      (stall),
      .geom_load  (geom_load),
      .frame_start(frame_start),
      .beat_valid (beat_valid),
      .beat_data  (beat_data)
  );

  sch_ingest_geom u_geom (
      .clk (clk),
      .load(geom_load),
      .cfg   (cfg),
      .raster(raster),
      .geom  (geom)
  );

  // the reader starts once the geometry register holds the new frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reader_start <= 1'b0;
    end else begin
      reader_start <= frame_start;
    end
  end

  // ===========================================================================
  // Line buffer
  // ===========================================================================

  sch_ingest_lbuf u_lbuf (
      .clk        (clk),
      .rst_n      (rst_n),
      .depth10    (depth10),
      .beat_valid (beat_valid),
      .beat_data  (beat_data),
      .stall      (stall),
      .read_enable(read_enable),
      .read_addr  (read_addr),
      .read_slot  (read_slot),
      .read_data  (read_data),
      .free_ptr   (free_ptr),
      .write_ptr  (write_ptr)
  );

  // ===========================================================================
  // Block reader
  // ===========================================================================

  sch_ingest_blocks u_blocks (
      .clk        (clk),
      .rst_n      (rst_n),
      .geom       (geom),
      .start      (reader_start),
      .qp         (cfg.fmt.qp_init),
      .read_slot  (read_slot),
      .write_ptr  (write_ptr),
      .read_data  (read_data),
      .read_enable(read_enable),
      .read_addr  (read_addr),
      .free_ptr   (free_ptr),
      .busy       (blocks_busy),
      .blk        (blk)
  );

  assign reader_busy = blocks_busy || reader_start;

endmodule
