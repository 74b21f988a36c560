// =============================================================================
// sch_ingest_lbuf.sv : color transform and two-line ring buffer
// =============================================================================

module sch_ingest_lbuf
  import sch_pkg::*;
  import sch_ingest_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 depth10,
    input  logic                 beat_valid,
    input  logic [    BeatW-1:0] beat_data,
    output logic                 stall,
    input  logic                 read_enable,
    input  logic [RingAddrW-1:0] read_addr,
    output logic                 read_slot,
    output logic [RingWordW-1:0] read_data,
    input  logic [ RingPtrW-1:0] free_ptr,
    output logic [ RingPtrW-1:0] write_ptr
);

  // The space test reads the top bit of the pointer difference.
  if (RingDepth != 2 ** RingAddrW) begin : g_bad_depth
    $error("sch_ingest_lbuf: the ring depth must be a power of two");
  end

  sch_ycc_t [PixelsPerBeat-1:0] converted;
  logic                         conv_valid;
  logic     [     BeatYccW-1:0] conv_data;
  logic                         half_valid;
  logic     [     BeatYccW-1:0] half_data;
  logic                         word_done;
  logic                         pending_valid;
  logic     [    RingWordW-1:0] pending_data;
  logic                         write_slot;
  logic                         write_fire;
  logic     [     RingPtrW-1:0] occupancy;
  logic                         space;
  logic                         ram_enable;
  logic     [    RingAddrW-1:0] ram_addr;

  // ===========================================================================
  // Color transform
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < PixelsPerBeat; p++) begin
      converted[p] = rgb_to_ycc(beat_data[p*RgbW+:RgbW], depth10);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      conv_valid <= 1'b0;
    end else if (!stall) begin
      conv_valid <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall && beat_valid) begin
      conv_data <= converted;
    end
  end

  // ===========================================================================
  // Word packing
  // ===========================================================================

  // Lines hold an even number of beats, so a word never spans two lines.
  assign word_done = conv_valid && half_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_valid <= 1'b0;
    end else if (!stall && conv_valid) begin
      half_valid <= !half_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall && conv_valid && !half_valid) begin
      half_data <= conv_data;
    end
  end

  // A finished word may wait one clock for its write slot while the next
  // word fills. A gap-free input never stalls on the slot phase.
  assign stall = word_done && pending_valid && !write_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
    end else if (word_done && !stall) begin
      pending_valid <= 1'b1;
    end else if (write_fire) begin
      pending_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (word_done && !stall) begin
      pending_data <= {conv_data, half_data};
    end
  end

  // ===========================================================================
  // Ring access
  // ===========================================================================

  // Clocks alternate between a write slot and a read slot.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_slot <= 1'b1;
    end else begin
      write_slot <= !write_slot;
    end
  end

  assign read_slot  = !write_slot;

  // The writer stops at a full ring. Every word from the reader's free
  // pointer to the write pointer is unread or waits for its partner line.
  assign occupancy  = write_ptr - free_ptr;
  assign space      = !occupancy[RingPtrW-1];
  assign write_fire = write_slot && pending_valid && space;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
    end else if (write_fire) begin
      write_ptr <= write_ptr + 1'b1;
    end
  end

  assign ram_enable = write_fire || (read_slot && read_enable);
  assign ram_addr   = write_fire ? write_ptr[RingAddrW-1:0] : read_addr;

  sch_ram_sp #(
      .WIDTH(RingWordW),
      .DEPTH(RingDepth)
  ) u_ring (
      .clk  (clk),
      .en   (ram_enable),
      .we   (write_fire),
      .addr (ram_addr),
      .wdata(pending_data),
      .rdata(read_data)
  );

endmodule
