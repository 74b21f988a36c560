// =============================================================================
// sch_dec_parse_buffer.sv : read buffer RAM and slot lookahead
// =============================================================================

module sch_dec_parse_buffer
  import sch_pkg::*;
  import sch_dec_parse_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic [   WindowShiftW-1:0]                window_shift,
    input  logic                                      write_valid,
    input  logic                                      write_full,
    output logic                                      write_take,
    input  logic [      SliceColW-1:0]                write_col,
    input  logic [    BufferAddrW-1:0]                write_line,
    input  logic [          LineW-1:0]                write_data,
    input  logic                                      load_valid,
    input  logic [                1:0]                load_buffer,
    input  logic [      SliceColW-1:0]                load_col,
    input  logic [       LinePtrW-1:0]                load_line,
    input  logic [      LineByteW-1:0]                load_drop,
    input  logic                                      release_valid,
    input  logic                                      release_keep,
    input  logic [     SlotCountW-1:0]                consume,
    output logic [                2:0][SliceColW-1:0] query_col,
    input  logic [                2:0][ LinePtrW-1:0] landed,
    output logic [          HeadW-1:0]                head,
    output logic [LookaheadCountW-1:0]                head_bytes
);

  localparam int Buffers = 3;
  localparam int Front = 0;
  localparam int Back = 1;
  localparam int Third = 2;
  localparam int BufferW = 2;

  // ===========================================================================
  // Lookahead state
  // ===========================================================================

  // The front buffer feeds the running segment, the back one the next and the
  // third the one after. A segment switch moves each buffer one place forward,
  // so the head always comes straight from a register. With release_keep the
  // old front moves to the back with its lines instead, because the segment
  // after next continues it and a short segment leaves too few clocks to read
  // them again.
  logic [Buffers-1:0]                      busy;
  logic [Buffers-1:0][     LookaheadW-1:0] data;
  logic [Buffers-1:0][LookaheadCountW-1:0] bytes;
  logic [Buffers-1:0][       LinePtrW-1:0] next_line;
  logic [Buffers-1:0][      LineByteW-1:0] drop;
  logic [Buffers-1:0][      SliceColW-1:0] col;

  logic                                    pending;
  logic [BufferW-1:0]                      pending_buffer;
  logic [Buffers-1:0]                      load_target;

  assign query_col  = col;
  assign head       = data[Front][HeadW-1:0];
  assign head_bytes = bytes[Front];

  always_comb begin
    for (int b = 0; b < Buffers; b++) begin
      load_target[b] = load_valid && load_buffer == BufferW'(b);
    end
  end

  // ===========================================================================
  // Consumption
  // ===========================================================================

  logic [Buffers-1:0][     LookaheadW-1:0] kept;
  logic [Buffers-1:0][LookaheadCountW-1:0] kept_bytes;

  // The step of this clock consumes from the front. A read counts the bytes
  // left after it, so the line is asked for in the clock that makes room for
  // it and can be used two clocks later.
  always_comb begin
    kept              = data;
    kept_bytes        = bytes;
    kept[Front]       = data[Front] >> (WordW * 32'(consume));
    kept_bytes[Front] = bytes[Front] - LookaheadCountW'(SlotBytes * 32'(consume));
  end

  // ===========================================================================
  // Port arbitration
  // ===========================================================================

  logic [Buffers-1:0] want;
  logic [Buffers-1:0] pick;
  logic [Buffers-1:0] grant;

  always_comb begin
    for (int b = 0; b < Buffers; b++) begin
      logic signed [LinePtrW-1:0] lead;
      logic [LookaheadCountW+1:0] committed;
      lead = $signed(landed[b] - next_line[b]);
      committed = (LookaheadCountW + 2)'(kept_bytes[b])
                + ((pending && pending_buffer == BufferW'(b)) ? (LookaheadCountW + 2)'(LineBytes) : '0);
      want[b]   = busy[b] && lead > 0 && 32'(committed) + LineBytes <= LookaheadBytes
                  && !load_target[b] && !(release_valid && b == Front);
    end

    // in order of the segments that the buffers feed
    pick = '0;
    if (want[Front]) begin
      pick[Front] = 1'b1;
    end else if (want[Back]) begin
      pick[Back] = 1'b1;
    end else if (want[Third]) begin
      pick[Third] = 1'b1;
    end
  end

  // ===========================================================================
  // RAM
  // ===========================================================================

  // Lines alternate between two banks, so a landing line and a read of the
  // other bank share a clock. A landing line waits for a read of its own bank,
  // except that it goes before the back and third buffers once the fetch's
  // hold is nearly full, because the read channel stops otherwise.
  localparam int Banks = 2;

  function automatic logic [BufferAddrW-1:0] line_address(
      logic [SliceColW-1:0] window, logic [BufferAddrW-1:0] line, logic [WindowShiftW-1:0] shift);
    logic [BufferAddrW-1:0] offset_mask;
    logic [BufferAddrW-1:0] window_base;
    offset_mask = {BufferAddrW{1'b1}} >> shift;
    window_base = BufferAddrW'(window) << (BufferAddrW - 32'(shift));
    return (window_base & ~offset_mask) | (line & offset_mask);
  endfunction

  logic                              read_grant;
  logic [    BufferW-1:0]            read_buffer;
  logic [  SliceColW-1:0]            read_col;
  logic [BufferAddrW-1:0]            read_line;
  logic [BufferAddrW-1:0]            read_address;
  logic [BufferAddrW-1:0]            write_address;
  logic                              clash;
  logic                              yield;
  logic                              read_bank;
  logic [      LineW-1:0]            rdata;
  logic [      Banks-1:0][LineW-1:0] bank_rdata;

  // the pick is one-hot
  always_comb begin
    read_buffer = '0;
    read_col    = '0;
    read_line   = '0;
    for (int b = 0; b < Buffers; b++) begin
      if (pick[b]) begin
        read_buffer = read_buffer | BufferW'(b);
        read_col    = read_col | col[b];
        read_line   = read_line | next_line[b][BufferAddrW-1:0];
      end
    end
  end

  assign read_address = line_address(read_col, read_line, window_shift);
  assign write_address = line_address(write_col, write_line, window_shift);
  assign clash = |pick && write_valid && read_address[0] == write_address[0];
  assign yield = clash && write_full && !pick[Front];
  assign grant = yield ? '0 : pick;
  assign read_grant = |grant;
  assign write_take = write_valid && !(clash && !yield);

  for (genvar k = 0; k < Banks; k++) begin : g_bank
    logic bank_write;
    logic bank_read;

    assign bank_write = write_take && write_address[0] == 1'(k);
    assign bank_read  = read_grant && read_address[0] == 1'(k);

    sch_ram_sp #(
        .WIDTH(LineW),
        .DEPTH(BufferLines / Banks)
    ) u_ram (
        .clk  (clk),
        .en   (bank_write || bank_read),
        .we   (bank_write),
        .addr (bank_write ? write_address[BufferAddrW-1:1] : read_address[BufferAddrW-1:1]),
        .wdata(write_data),
        .rdata(bank_rdata[k])
    );
  end

  assign rdata = bank_rdata[read_bank];

  // ===========================================================================
  // Lookahead update
  // ===========================================================================

  logic [   Buffers-1:0]                      busy_next;
  logic [   Buffers-1:0][     LookaheadW-1:0] data_next;
  logic [   Buffers-1:0][LookaheadCountW-1:0] bytes_next;
  logic [   Buffers-1:0][       LinePtrW-1:0] next_line_next;
  logic [   Buffers-1:0][      LineByteW-1:0] drop_next;
  logic [   Buffers-1:0][      SliceColW-1:0] col_next;
  logic [LookaheadW-1:0]                      placed;

  // One line lands per clock, so the buffers share its shifts.
  always_comb begin
    logic [     LookaheadW-1:0] chunk;
    logic [      LineByteW-1:0] pending_drop;
    logic [LookaheadCountW-1:0] pending_kept;
    pending_drop = '0;
    pending_kept = '0;
    for (int b = 0; b < Buffers; b++) begin
      if (pending_buffer == BufferW'(b)) begin
        pending_drop = drop[b];
        pending_kept = kept_bytes[b];
      end
    end
    chunk  = LookaheadW'(rdata >> (8 * 32'(pending_drop)));
    placed = chunk << (8 * 32'(pending_kept));
  end

  always_comb begin
    for (int b = 0; b < Buffers; b++) begin
      busy_next[b]      = busy[b];
      next_line_next[b] = next_line[b];
      drop_next[b]      = drop[b];
      col_next[b]       = col[b];
      data_next[b]      = kept[b];
      bytes_next[b]     = kept_bytes[b];
      if (pending && pending_buffer == BufferW'(b)) begin
        data_next[b]  = kept[b] | placed;
        bytes_next[b] = kept_bytes[b] + LookaheadCountW'(LineBytes - 32'(drop[b]));
        drop_next[b]  = '0;
      end
      if (grant[b]) begin
        next_line_next[b] = next_line[b] + 1'b1;
      end
      if (load_target[b]) begin
        busy_next[b]      = 1'b1;
        data_next[b]      = '0;
        bytes_next[b]     = '0;
        next_line_next[b] = load_line;
        drop_next[b]      = load_drop;
        col_next[b]       = load_col;
      end
    end
  end

  // A release never meets a load, because both wait on the running segment.
  // The front never reads in the clock of a release, so each line in flight
  // follows its buffer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy           <= '0;
      bytes          <= '0;
      next_line      <= '0;
      drop           <= '0;
      col            <= '0;
      data           <= '0;
      pending        <= 1'b0;
      pending_buffer <= '0;
      read_bank      <= 1'b0;
    end else begin
      pending        <= read_grant;
      pending_buffer <= read_buffer;
      read_bank      <= read_address[0];
      if (release_valid) begin
        pending_buffer   <= read_buffer == BufferW'(Third) ? BufferW'(Back) : BufferW'(Front);
        busy[Front]      <= busy_next[Back];
        data[Front]      <= data_next[Back];
        bytes[Front]     <= bytes_next[Back];
        next_line[Front] <= next_line_next[Back];
        drop[Front]      <= drop_next[Back];
        col[Front]       <= col_next[Back];
        busy[Third]      <= 1'b0;
        bytes[Third]     <= '0;
        if (release_keep) begin
          busy[Back]      <= busy_next[Front];
          data[Back]      <= data_next[Front];
          bytes[Back]     <= bytes_next[Front];
          next_line[Back] <= next_line_next[Front];
          drop[Back]      <= drop_next[Front];
          col[Back]       <= col_next[Front];
        end else begin
          busy[Back]      <= busy_next[Third];
          data[Back]      <= data_next[Third];
          bytes[Back]     <= bytes_next[Third];
          next_line[Back] <= next_line_next[Third];
          drop[Back]      <= drop_next[Third];
          col[Back]       <= col_next[Third];
        end
      end else begin
        busy      <= busy_next;
        data      <= data_next;
        bytes     <= bytes_next;
        next_line <= next_line_next;
        drop      <= drop_next;
        col       <= col_next;
      end
    end
  end

endmodule
