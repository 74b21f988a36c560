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
    input  logic [      SliceColW-1:0]                write_col,
    input  logic [    BufferAddrW-1:0]                write_line,
    input  logic [          LineW-1:0]                write_data,
    input  logic                                      load_valid,
    input  logic                                      load_buffer,
    input  logic [      SliceColW-1:0]                load_col,
    input  logic [       LinePtrW-1:0]                load_line,
    input  logic [      LineByteW-1:0]                load_drop,
    input  logic                                      release_valid,
    input  logic                                      release_buffer,
    input  logic                                      active,
    input  logic [     SlotCountW-1:0]                consume,
    output logic [                1:0][SliceColW-1:0] query_col,
    input  logic [                1:0][ LinePtrW-1:0] landed,
    output logic [          HeadW-1:0]                head,
    output logic [LookaheadCountW-1:0]                head_bytes
);

  localparam int Buffers = 2;

  // ===========================================================================
  // Lookahead state
  // ===========================================================================

  logic [Buffers-1:0]                      busy;
  logic [Buffers-1:0][     LookaheadW-1:0] data;
  logic [Buffers-1:0][LookaheadCountW-1:0] bytes;
  logic [Buffers-1:0][       LinePtrW-1:0] next_line;
  logic [Buffers-1:0][      LineByteW-1:0] drop;
  logic [Buffers-1:0][      SliceColW-1:0] col;

  logic                                    pending;
  logic                                    pending_buffer;

  assign query_col  = col;
  assign head       = data[active][HeadW-1:0];
  assign head_bytes = bytes[active];

  // ===========================================================================
  // Port arbitration
  // ===========================================================================

  logic [Buffers-1:0] want;
  logic [Buffers-1:0] grant;

  always_comb begin
    for (int b = 0; b < Buffers; b++) begin
      logic signed [LinePtrW-1:0] lead;
      logic [LookaheadCountW+1:0] committed;
      lead = $signed(landed[b] - next_line[b]);
      committed = (LookaheadCountW + 2)'(bytes[b])
                + ((pending && pending_buffer == 1'(b)) ? (LookaheadCountW + 2)'(LineBytes) : '0);
      want[b]   = busy[b] && lead > 0 && 32'(committed) + LineBytes <= LookaheadBytes
                  && !(load_valid && load_buffer == 1'(b)) && !(release_valid && release_buffer == 1'(b));
    end
    grant = '0;
    if (!write_valid) begin
      if (want[active]) begin
        grant[active] = 1'b1;
      end else if (want[!active]) begin
        grant[!active] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // RAM
  // ===========================================================================

  function automatic logic [BufferAddrW-1:0] line_address(
      logic [SliceColW-1:0] window, logic [BufferAddrW-1:0] line, logic [WindowShiftW-1:0] shift);
    logic [BufferAddrW-1:0] offset_mask;
    logic [BufferAddrW-1:0] window_base;
    offset_mask = {BufferAddrW{1'b1}} >> shift;
    window_base = BufferAddrW'(window) << (BufferAddrW - 32'(shift));
    return (window_base & ~offset_mask) | (line & offset_mask);
  endfunction

  logic                   read_grant;
  logic                   read_buffer;
  logic [BufferAddrW-1:0] address;
  logic [      LineW-1:0] rdata;

  assign read_grant = |grant;
  assign read_buffer = grant[1];
  assign address = write_valid ? line_address(
      write_col, write_line, window_shift
  ) : line_address(
      col[read_buffer], next_line[read_buffer][BufferAddrW-1:0], window_shift
  );

  sch_ram_sp #(
      .WIDTH(LineW),
      .DEPTH(BufferLines)
  ) u_ram (
      .clk  (clk),
      .en   (write_valid || read_grant),
      .we   (write_valid),
      .addr (address),
      .wdata(write_data),
      .rdata(rdata)
  );

  // ===========================================================================
  // Lookahead update
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy           <= '0;
      bytes          <= '0;
      next_line      <= '0;
      drop           <= '0;
      col            <= '0;
      data           <= '0;
      pending        <= 1'b0;
      pending_buffer <= 1'b0;
    end else begin
      pending        <= read_grant;
      pending_buffer <= read_buffer;
      for (int b = 0; b < Buffers; b++) begin
        logic [     LookaheadW-1:0] kept;
        logic [LookaheadCountW-1:0] kept_bytes;
        logic [     LookaheadW-1:0] chunk;
        kept       = data[b];
        kept_bytes = bytes[b];
        if (active == 1'(b)) begin
          kept       = kept >> (WordW * 32'(consume));
          kept_bytes = kept_bytes - LookaheadCountW'(SlotBytes * 32'(consume));
        end
        if (pending && pending_buffer == 1'(b)) begin
          chunk      = LookaheadW'(rdata >> (8 * 32'(drop[b])));
          kept       = kept | (chunk << (8 * 32'(kept_bytes)));
          kept_bytes = kept_bytes + LookaheadCountW'(LineBytes - 32'(drop[b]));
          drop[b] <= '0;
        end
        if (grant[b]) begin
          next_line[b] <= next_line[b] + 1'b1;
        end
        data[b]  <= kept;
        bytes[b] <= kept_bytes;
        if (release_valid && release_buffer == 1'(b)) begin
          busy[b]  <= 1'b0;
          data[b]  <= '0;
          bytes[b] <= '0;
        end
        if (load_valid && load_buffer == 1'(b)) begin
          busy[b]      <= 1'b1;
          data[b]      <= '0;
          bytes[b]     <= '0;
          next_line[b] <= load_line;
          drop[b]      <= load_drop;
          col[b]       <= load_col;
        end
      end
    end
  end

endmodule
