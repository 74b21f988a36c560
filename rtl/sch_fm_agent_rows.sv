// =============================================================================
// sch_fm_agent_rows.sv : open slice rows of one memory direction
// =============================================================================

module sch_fm_agent_rows
  import sch_pkg::*;
#(
    parameter int DEPTH = 4,
    parameter int SEQ_W = 8
) (
    input  logic                 clk,
    input  logic                 rst_n,
    // open a row
    input  logic                 open_valid,
    input  logic [SliceRowW-1:0] open_row,
    output logic                 full,
    // row end marker, in row order
    input  logic                 end_valid,
    input  logic [SliceRowW-1:0] end_row,
    input  logic [    SEQ_W-1:0] end_seq,
    // bursts completed so far
    input  logic [    SEQ_W-1:0] done_count,
    // lookups
    input  logic [SliceRowW-1:0] write_row,
    output logic                 write_hit,
    input  logic [SliceRowW-1:0] read_row,
    output logic                 read_hit
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic [SliceRowW-1:0] row       [DEPTH];
  logic [    SEQ_W-1:0] seq       [DEPTH];
  logic [    DEPTH-1:0] valid;
  logic [    DEPTH-1:0] ended;
  logic [    PTR_W-1:0] head;
  logic [    PTR_W-1:0] tail;
  logic [    PTR_W-1:0] end_ptr;
  logic [  COUNT_W-1:0] count;
  logic [    SEQ_W-1:0] head_gap;
  logic                 head_done;
  logic                 push;
  logic                 pop;
  logic                 mark;

  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] pointer);
    return pointer == PTR_W'(DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  // ===========================================================================
  // Queue moves
  // ===========================================================================

  // The oldest row leaves once its end is marked and the completion count
  // has reached the burst count recorded with the end. The two counts stay
  // within half the sequence range of each other, so the sign of their
  // difference orders them.
  assign head_gap = done_count - seq[head];
  assign head_done = valid[head] && ended[head] && !head_gap[SEQ_W-1];

  assign push = open_valid && !full;
  assign pop = head_done;
  assign mark = end_valid && valid[end_ptr] && !ended[end_ptr] && row[end_ptr] == end_row;
  assign full = count == COUNT_W'(DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid   <= '0;
      ended   <= '0;
      head    <= '0;
      tail    <= '0;
      end_ptr <= '0;
      count   <= '0;
    end else begin
      if (push) begin
        valid[tail] <= 1'b1;
        ended[tail] <= 1'b0;
        tail        <= advance(tail);
      end
      if (mark) begin
        ended[end_ptr] <= 1'b1;
        end_ptr        <= advance(end_ptr);
      end
      if (pop) begin
        valid[head] <= 1'b0;
        head        <= advance(head);
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      row[tail] <= open_row;
    end
    if (mark) begin
      seq[end_ptr] <= end_seq;
    end
  end

  // ===========================================================================
  // Lookups
  // ===========================================================================

  always_comb begin
    write_hit = 1'b0;
    read_hit  = 1'b0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (valid[entry] && row[entry] == write_row) begin
        write_hit = 1'b1;
      end
      if (valid[entry] && row[entry] == read_row) begin
        read_hit = 1'b1;
      end
    end
  end

endmodule
