// =============================================================================
// sch_fm_agent_burst.sv : address pipeline and AXI burst generator
// =============================================================================

module sch_fm_agent_burst
  import sch_pkg::*;
#(
    parameter int SIDE_W      = 1,
    parameter int SEQ_W       = 8,
    parameter int OUTSTANDING = 8
) (
    input  logic                 clk,
    input  logic                 rst_n,
    // commands from the interlock
    input  logic                 cmd_valid,
    output logic                 cmd_ready,
    input  logic                 cmd_marker,
    input  logic                 cmd_frame,
    input  logic [SliceIdxW-1:0] cmd_slice,
    input  logic [SliceRowW-1:0] cmd_row,
    input  logic [ BeatOffW-1:0] cmd_beat,
    input  logic [BurstLenW-1:0] cmd_len,
    input  logic [   SIDE_W-1:0] cmd_side,
    // frame geometry
    input  logic [         27:0] base_beats,
    input  logic [ BeatOffW-1:0] slice_beats,
    // address channel
    output logic                 addr_valid,
    input  logic                 addr_ready,
    output logic [         31:0] addr,
    output logic [          7:0] addr_len,
    output logic [   SIDE_W-1:0] addr_side,
    output logic                 addr_cmd_last,
    output logic                 load_single,
    // burst completions (write response or last read beat)
    input  logic                 burst_done,
    // markers, with the number of bursts issued before them
    output logic                 mark_valid,
    input  logic                 mark_ready,
    output logic                 mark_frame,
    output logic [SliceRowW-1:0] mark_row,
    output logic [    SEQ_W-1:0] mark_seq,
    output logic [    SEQ_W-1:0] done_count
);

  localparam int BEAT_ADDR_W = 28;
  localparam int BEATS_LOW_W = 16;
  localparam int BEATS_HIGH_W = BeatOffW - BEATS_LOW_W;
  localparam int PRODUCT_LOW_W = BEAT_ADDR_W;
  localparam int PRODUCT_HIGH_W = SliceIdxW + BEATS_HIGH_W;
  localparam int PAGE_BEATS_W = 8;
  localparam int PENDING_W = $clog2(OUTSTANDING + 1);

  // ===========================================================================
  // Stage 1: partial products
  // ===========================================================================

  logic                      product_valid;
  logic                      product_ready;
  logic                      product_marker;
  logic                      product_frame;
  logic [     SliceRowW-1:0] product_row;
  logic [      BeatOffW-1:0] product_beat;
  logic [     BurstLenW-1:0] product_len;
  logic [        SIDE_W-1:0] product_side;
  logic [ PRODUCT_LOW_W-1:0] product_low;
  logic [PRODUCT_HIGH_W-1:0] product_high;

  assign cmd_ready = !product_valid || product_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else if (cmd_ready) begin
      product_valid <= cmd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_ready && cmd_valid) begin
      product_marker <= cmd_marker;
      product_frame <= cmd_frame;
      product_row <= cmd_row;
      product_beat <= cmd_beat;
      product_len <= cmd_len;
      product_side <= cmd_side;
      product_low <= PRODUCT_LOW_W'(cmd_slice) * PRODUCT_LOW_W'(slice_beats[BEATS_LOW_W-1:0]);
      product_high   <= PRODUCT_HIGH_W'(cmd_slice) * PRODUCT_HIGH_W'(slice_beats[BeatOffW-1:BEATS_LOW_W]);
    end
  end

  // ===========================================================================
  // Stage 2: beat address
  // ===========================================================================

  logic                   item_valid;
  logic                   item_ready;
  logic                   item_marker;
  logic                   item_frame;
  logic [  SliceRowW-1:0] item_row;
  logic [  BurstLenW-1:0] item_len;
  logic [     SIDE_W-1:0] item_side;
  logic [BEAT_ADDR_W-1:0] item_addr;
  logic [BEAT_ADDR_W-1:0] high_shifted;

  assign product_ready = !item_valid || item_ready;
  assign high_shifted  = BEAT_ADDR_W'({product_high, {BEATS_LOW_W{1'b0}}});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_valid <= 1'b0;
    end else if (product_ready) begin
      item_valid <= product_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (product_ready && product_valid) begin
      item_marker <= product_marker;
      item_frame  <= product_frame;
      item_row    <= product_row;
      item_len    <= product_len;
      item_side   <= product_side;
      item_addr   <= base_beats + product_low + high_shifted
                   + BEAT_ADDR_W'(product_beat);
    end
  end

  // ===========================================================================
  // Stage 3: burst split at 4 KB and markers
  // ===========================================================================

  // A burst that would cross a 4 KB page ends at the page, and the rest of
  // the command follows as a second burst into the next page.
  logic [ PAGE_BEATS_W:0] page_end;
  logic                   crosses;
  logic [  BurstLenW-1:0] first_len;
  logic [  BurstLenW-1:0] rest_len;
  logic                   second;
  logic                   burst_load;
  logic                   addr_held;
  logic                   credit;
  logic                   addr_free;
  logic                   item_burst;
  logic [      SEQ_W-1:0] issue_count;
  logic [  PENDING_W-1:0] pending;
  logic [  PENDING_W-1:0] pending_next;
  logic [BEAT_ADDR_W-1:0] burst_addr;
  logic [  BurstLenW-1:0] burst_len;
  logic                   burst_last;

  assign page_end = {1'b0, item_addr[PAGE_BEATS_W-1:0]} + (PAGE_BEATS_W + 1)'(item_len);
  assign crosses = page_end[PAGE_BEATS_W];
  assign first_len = ~item_addr[BurstLenW-1:0];
  assign rest_len = item_len - first_len - 1'b1;

  assign credit = pending != PENDING_W'(OUTSTANDING);
  assign addr_free = !addr_valid || addr_ready;
  assign item_burst = item_valid && !item_marker;
  assign burst_load = item_burst && addr_free && credit;

  always_comb begin
    if (second) begin
      burst_addr = item_addr + BEAT_ADDR_W'(first_len) + 1'b1;
      burst_len  = rest_len;
      burst_last = 1'b1;
    end else if (crosses) begin
      burst_addr = item_addr;
      burst_len  = first_len;
      burst_last = 1'b0;
    end else begin
      burst_addr = item_addr;
      burst_len  = item_len;
      burst_last = 1'b1;
    end
  end

  assign load_single = burst_load && burst_last && !second;

  assign mark_valid = item_valid && item_marker;
  assign mark_frame = item_frame;
  assign mark_row = item_row;
  assign mark_seq = issue_count;
  assign item_ready = item_marker ? mark_ready : burst_load && burst_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second <= 1'b0;
    end else if (burst_load) begin
      second <= !burst_last;
    end
  end

  // ===========================================================================
  // Address channel and counts
  // ===========================================================================

  // Gated so that the channel is quiet in the clock that rst_n falls
  assign addr_valid   = rst_n && addr_held;

  assign pending_next = pending + PENDING_W'(burst_load) - PENDING_W'(burst_done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addr_held   <= 1'b0;
      issue_count <= '0;
      done_count  <= '0;
      pending     <= '0;
    end else begin
      if (addr_free) begin
        addr_held <= burst_load;
      end
      issue_count <= issue_count + SEQ_W'(burst_load);
      done_count  <= done_count + SEQ_W'(burst_done);
      pending     <= pending_next;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_load) begin
      addr          <= {burst_addr, 4'b0000};
      addr_len      <= 8'(burst_len);
      addr_side     <= item_side;
      addr_cmd_last <= burst_last;
    end
  end

endmodule
