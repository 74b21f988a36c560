// =============================================================================
// sch_tb_dpi_pkg.sv : imports of the C++ testbench harness
// =============================================================================

package sch_tb_dpi_pkg;

  // ---------------------------------------------------------------------------
  // Clock ticks
  // ---------------------------------------------------------------------------
  import "DPI-C" function void tb_axi_tick(
    input bit reset,
    input bit aw_valid,
    input int aw_id,
    input int aw_address,
    input int aw_length,
    input int aw_size,
    input int aw_burst,
    input bit w_valid,
    input bit [127:0] w_data,
    input int w_strobe,
    input bit w_last,
    input bit b_ready,
    input bit ar_valid,
    input int ar_id,
    input int ar_address,
    input int ar_length,
    input int ar_size,
    input int ar_burst,
    input bit r_ready,
    output bit aw_ready,
    output bit w_ready,
    output bit b_valid,
    output int b_id,
    output int b_resp,
    output bit ar_ready,
    output bit r_valid,
    output int r_id,
    output bit [127:0] r_data,
    output int r_resp,
    output bit r_last
  );

  import "DPI-C" function void tb_src_tick(
    input bit reset,
    input bit ready,
    output bit valid,
    output bit [119:0] data,
    output int user
  );

  import "DPI-C" function void tb_panel_tick(
    input bit reset,
    input bit valid,
    input bit [119:0] data,
    input int user,
    output bit ready
  );

  import "DPI-C" function void tb_rec(
    input int side,
    input int slice,
    input int n,
    input int mode,
    input int qp,
    input bit [511:0] pix
  );

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  import "DPI-C" function void tb_start(
    input int seed,
    input int has_10bit,
    input int has_bp,
    input string images
  );

  import "DPI-C" function void tb_cfg(
    input int frame_w,
    input int frame_h,
    input int slice_w,
    input int slice_h,
    input int depth10,
    input int bpp,
    input int qp_init,
    input int fm_base,
    input int partial,
    input int col0,
    input int col1,
    input int row0,
    input int row1
  );

  import "DPI-C" function void tb_cfg_qp_entry(
    input int index,
    input int threshold,
    input int qp
  );

  import "DPI-C" function void tb_set_mode_mask(input int mask);
  import "DPI-C" function int tb_cfg_legal();
  import "DPI-C" function int tb_cfg_slice_bytes();
  import "DPI-C" function int tb_cfg_slices();
  import "DPI-C" function void tb_require_midpoint(input int on);

  // ---------------------------------------------------------------------------
  // Frames and scoreboards
  // ---------------------------------------------------------------------------
  import "DPI-C" function int tb_src_frame(
    input string spec,
    input int seed,
    input int fault,
    input int arg0,
    input int arg1,
    input int refused
  );

  import "DPI-C" function void tb_src_junk(
    input int amount,
    input int seed
  );
  import "DPI-C" function void tb_src_gaps(input int percent);
  import "DPI-C" function void tb_src_stall_report();
  import "DPI-C" function int tb_src_pending();
  import "DPI-C" function int tb_src_accepted();
  import "DPI-C" function int tb_src_frame_cycle(
    input int id,
    input int which
  );

  import "DPI-C" function int tb_check_memory(input int id);
  import "DPI-C" function int tb_enc_pending();
  import "DPI-C" function int tb_enc_modes(input int id);
  import "DPI-C" function int tb_enc_last_headroom(input int id);
  import "DPI-C" function int tb_cfg_forced_reserve();
  import "DPI-C" function int tb_mem_load(
    input string spec,
    input int seed,
    input int mask
  );
  import "DPI-C" function int tb_mem_corrupt(
    input int kind,
    input int amount,
    input int seed,
    input int components
  );
  import "DPI-C" function int tb_dec_expect(input int clear);
  import "DPI-C" function int tb_dec_expect_frame(
    input int id,
    input int clear
  );
  import "DPI-C" function int tb_dec_last_newest();
  import "DPI-C" function int tb_dec_rec_frames();
  import "DPI-C" function int tb_dec_bound_blocks();
  import "DPI-C" function int tb_dec_rec_open();
  import "DPI-C" function int tb_dec_frame_cycle(input int which);

  import "DPI-C" function void tb_panel_timing(
    input int line_blank,
    input int frame_blank,
    input int gap
  );
  import "DPI-C" function int tb_panel_frames();
  import "DPI-C" function void tb_panel_starve_report();
  import "DPI-C" function int tb_panel_gaps();
  import "DPI-C" function int tb_panel_busy();

  // ---------------------------------------------------------------------------
  // Frame memory
  // ---------------------------------------------------------------------------
  import "DPI-C" function void tb_axi_timing(
    input int latency,
    input int extra_write,
    input int extra_read,
    input int ready_gap,
    input int valid_gap
  );
  import "DPI-C" function void tb_axi_read_pacing(
    input int on,
    input int off
  );
  import "DPI-C" function void tb_axi_write_errors(
    input int amount,
    input int response
  );
  import "DPI-C" function void tb_axi_poison(
    input int address,
    input int response
  );
  import "DPI-C" function void tb_axi_unpoison_all();
  import "DPI-C" function void tb_axi_forget_writes();
  import "DPI-C" function int tb_axi_stat(input int which);
  import "DPI-C" function int tb_axi_first(
    input  int which,
    output int address
  );
  import "DPI-C" function int tb_cycle();
  import "DPI-C" function void tb_rows_watch(input int on);
  import "DPI-C" function void tb_rows_wait(
    input int low,
    input int high
  );
  import "DPI-C" function int tb_rows_check();

  // ---------------------------------------------------------------------------
  // Reset and report
  // ---------------------------------------------------------------------------
  import "DPI-C" function void tb_reset_models();
  import "DPI-C" function void tb_fail(input string message);
  import "DPI-C" function void tb_note(input string message);
  import "DPI-C" function void tb_count_register();
  import "DPI-C" function int tb_checks(input int which);
  import "DPI-C" function int tb_report();

  // ---------------------------------------------------------------------------
  // Statistic and fault codes
  // ---------------------------------------------------------------------------
  localparam int StatAw = 0;
  localparam int StatAr = 1;
  localparam int StatReadBeats = 3;
  localparam int StatWriteErrors = 4;
  localparam int StatReadErrors = 5;
  localparam int StatMostWrites = 6;
  localparam int StatMostReads = 7;
  localparam int StatWritesOpen = 8;
  localparam int StatReadsOpen = 9;
  localparam int StatErrorsQueued = 10;

  localparam int CheckOutputFrames = 2;

  localparam int FaultNone = 0;
  localparam int FaultBeforeSof = 1;
  localparam int FaultAfterFrame = 2;
  localparam int FaultShortLine = 3;
  localparam int FaultSofEol = 4;
  localparam int FaultLongLine = 5;
  localparam int FaultEarlySof = 6;

  localparam int RespSlverr = 2;
  localparam int RespDecerr = 3;

  localparam int MaskTransform = 1;
  localparam int MaskDpcm = 2;
  localparam int MaskBp = 4;
  localparam int MaskMidpoint = 8;
  localparam int MaskFlat = 16;
  localparam int MaskAll = 31;

endpackage
