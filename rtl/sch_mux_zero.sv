// =============================================================================
// sch_mux_zero.sv : zero-fill and row-end queue of the mux
// =============================================================================

module sch_mux_zero
  import sch_pkg::*;
  import sch_mux_pkg::*;
#(
    parameter int DEPTH = 256
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic          [       BeatOffW-1:0] slice_beats,
    input  logic                                push_valid,
    output logic                                push_ready,
    input  sch_mux_zero_t                       push_entry,
    output logic                                offer_valid,
    output sch_mux_cmd_t                        offer,
    input  logic                                take,
    output logic                                idle,
    output logic          [$clog2(DEPTH+1)-1:0] count
);

  localparam int EntryW = $bits(sch_mux_zero_t);
  localparam int AddrW = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int CountW = $clog2(DEPTH + 1);

  typedef struct packed {
    sch_mux_zero_t       entry;
    logic [BeatOffW-1:0] beats;
  } chunk_t;

  logic                       head_valid;
  logic                       head_ready;
  logic          [EntryW-1:0] head_data;
  sch_mux_zero_t              head;
  chunk_t                     chunk;
  logic                       active;
  logic                       finished;

  // ===========================================================================
  // Queue on the single-port RAM
  // ===========================================================================

  // An entry of 47 bits fits one 256x48 macro, so the queue takes all 256
  // words of it. A push takes the port, and the head is read in a clock
  // without one. The RAM output holds the head until the chunker takes it,
  // because it changes only on a read.
  logic                       push;
  logic                       read;
  logic          [ AddrW-1:0] write_addr;
  logic          [ AddrW-1:0] read_addr;
  logic          [CountW-1:0] stored;

  function automatic logic [AddrW-1:0] advance(input logic [AddrW-1:0] addr);
    return addr == AddrW'(DEPTH - 1) ? '0 : addr + 1'b1;
  endfunction

  assign push = push_valid && push_ready;
  assign read = !push && stored != '0 && (!head_valid || head_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_addr <= '0;
      read_addr  <= '0;
      stored     <= '0;
      head_valid <= 1'b0;
      push_ready <= 1'b0;
    end else begin
      if (push) begin
        write_addr <= advance(write_addr);
      end
      if (read) begin
        read_addr <= advance(read_addr);
      end
      stored     <= stored + CountW'(push) - CountW'(read);
      head_valid <= read || (head_valid && !head_ready);
      push_ready <= count + CountW'(push) - CountW'(head_valid && head_ready) < CountW'(DEPTH);
    end
  end

  assign count = stored + CountW'(head_valid);

  sch_ram_sp #(
      .WIDTH(EntryW),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (push || read),
      .we   (push),
      .addr (push ? write_addr : read_addr),
      .wdata(push_entry),
      .rdata(head_data)
  );

  assign head = sch_mux_zero_t'(head_data);
  assign head_ready = !active;

  // ===========================================================================
  // Chunker
  // ===========================================================================

  assign finished = chunk.entry.kind != ZeroFill || chunk.beats <= BeatOffW'(BurstBeats);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (!active) begin
      active <= head_valid;
    end else if (take && finished) begin
      active <= 1'b0;
    end
  end

  // The slice size holds for the whole frame, so the beats of a fill are
  // counted from it here instead of being queued.
  always_ff @(posedge clk) begin
    if (!active) begin
      chunk.entry <= head;
      chunk.beats <= slice_beats - head.beat;
    end else if (take) begin
      chunk.entry.beat <= chunk.entry.beat + BeatOffW'(BurstBeats);
      chunk.beats      <= chunk.beats - BeatOffW'(BurstBeats);
    end
  end

  // ===========================================================================
  // Command
  // ===========================================================================

  assign offer_valid = active;
  assign idle = !active && !head_valid && stored == '0;

  always_comb begin
    case (chunk.entry.kind)
      ZeroRowEnd: offer.kind = WrRowEnd;
      ZeroFrameEnd: offer.kind = WrFrameEnd;
      default: offer.kind = WrZero;
    endcase
    offer.slice = chunk.entry.slice;
    offer.row   = chunk.entry.row;
    offer.beat  = chunk.entry.beat;
    if (chunk.entry.kind != ZeroFill) begin
      offer.len = '0;
    end else if (chunk.beats >= BeatOffW'(BurstBeats)) begin
      offer.len = BurstLenW'(BurstBeats - 1);
    end else begin
      offer.len = BurstLenW'(chunk.beats - 1'b1);
    end
  end

endmodule
