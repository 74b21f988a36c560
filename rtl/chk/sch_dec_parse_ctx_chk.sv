// =============================================================================
// sch_dec_parse_ctx_chk.sv : demux context store checker
// =============================================================================

module sch_dec_parse_ctx_chk
  import sch_pkg::*;
  import sch_dec_parse_pkg::*;
#(
    parameter int BANKS     = 3,
    parameter int RAM_DEPTH = 512,
    parameter int RAM_ADDRW = 9
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    frame_init,
    input logic                                    fire,
    input logic                                    segment_end,
    input logic                                    slice_end,
    input logic [    SliceColW-1:0]                col,
    input ctx_t                                    step_next,
    input logic                                    load,
    input logic                                    take,
    input logic                                    source_fresh,
    input logic [    SliceColW-1:0]                source_col,
    input ctx_t                                    source,
    input logic [        BANKS-1:0]                hit,
    input logic [        BANKS-1:0]                write_hit,
    input logic [        BANKS-1:0]                ready,
    input logic [        BANKS-1:0][SliceColW-1:0] home,
    input logic                                    start,
    input logic [$clog2(BANKS)-1:0]                victim,
    input logic                                    capture,
    input logic                                    ram_en,
    input logic                                    ram_we,
    input logic [    RAM_ADDRW-1:0]                ram_addr
);

  localparam int Columns = 2 ** SliceColW;

  // ===========================================================================
  // Banks
  // ===========================================================================

  a_write_bank :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) fire && segment_end |-> |write_hit)
  else $error("%m: column %0d ended its segment without a bank", col);

  a_take_found :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) take && !source_fresh |-> |hit)
  else $error("%m: column %0d lost its bank before its segment started", source_col);

  a_one_hit :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) $onehot0(
      hit
  ) && $onehot0(
      write_hit
  ))
  else $error("%m: more than one bank answers a column");

  for (genvar a = 0; a < BANKS; a++) begin : g_home
    for (genvar b = a + 1; b < BANKS; b++) begin : g_other
      a_home_unique :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) !(ready[a] && ready[b] && home[a] == home[b]))
      else $error("%m: banks %0d and %0d both hold column %0d", a, b, home[a]);
    end
  end

  a_written_bank_kept :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) start && fire && segment_end |-> !write_hit[victim])
  else $error("%m: bank %0d was taken in the clock its segment-end context was written", victim);

  a_start_after_capture :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) start |-> !capture && !ram_en)
  else $error("%m: a job started while the previous one was still running");

  a_capture_after_read :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  ) || frame_init) capture |-> $past(
      rst_n && ram_en && !ram_we
  ))
  else $error("%m: a capture without a read before it");

  // ===========================================================================
  // Contents
  // ===========================================================================

  // Every context that a segment end leaves is kept here, so a load is
  // compared with the last one written for its column.
  ctx_t [  Columns-1:0] shadow;
  logic [  Columns-1:0] shadow_valid;
  logic [RAM_DEPTH-1:0] written;

  always_ff @(posedge clk) begin
    if (!rst_n || frame_init) begin
      shadow_valid <= '0;
      written      <= '0;
    end else begin
      if (fire && segment_end) begin
        shadow_valid[col] <= !slice_end;
      end
      if (ram_en && ram_we) begin
        written[ram_addr] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire && segment_end) begin
      shadow[col] <= step_next;
    end
  end

  a_load_open :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) load && !source_fresh |-> shadow_valid[source_col])
  else $error("%m: column %0d loaded a context that no segment left", source_col);

  a_load_value :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) load && !source_fresh |-> source == shadow[source_col])
  else $error("%m: column %0d loaded a context other than the one its segment left", source_col);

  // The RAM has no reset, so a word is read only after this frame wrote it.
  a_read_written :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  ) || frame_init) ram_en && !ram_we |-> written[ram_addr])
  else $error("%m: context word %0d read before this frame wrote it", ram_addr);

endmodule
