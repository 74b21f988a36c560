// =============================================================================
// sch_fifo.sv : synchronous valid/ready FIFO in flops
// =============================================================================

module sch_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  // The head entry sits in the output register, so the body holds one less.
  localparam int BodyDepth = DEPTH - 1;
  localparam int PointerWidth = BodyDepth > 1 ? $clog2(BodyDepth) : 1;
  localparam int CountWidth = $clog2(DEPTH + 1);
  localparam int BodyCountWidth = $clog2(BodyDepth + 1);
  localparam int ReadCodes = 2 ** PointerWidth;

  if (DEPTH < 2) begin : g_bad_depth
    $error("sch_fifo: DEPTH must be at least 2");
  end

  logic                      push;
  logic                      pop;
  logic                      head_load;
  logic                      body_read;
  logic                      body_write;
  logic [    CountWidth-1:0] count_next;
  logic [  PointerWidth-1:0] write_pointer;
  logic [  PointerWidth-1:0] read_pointer;
  logic [BodyCountWidth-1:0] body_count;
  logic [         WIDTH-1:0] body          [BodyDepth];
  logic [         WIDTH-1:0] body_read_tree[ReadCodes];
  logic [         WIDTH-1:0] body_head;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // ===========================================================================
  // Head and body moves
  // ===========================================================================

  // head takes the oldest body entry, else the input when the body is empty
  assign head_load = !out_valid || pop;
  assign body_read = head_load && body_count != '0;
  assign body_write = push && !(head_load && body_count == '0);

  // Where DEPTH - 1 is not a power of two, the pointer codes past the last
  // entry never occur. The read tree gives each of them the entry in the
  // lower half, so every read is in range and the tree keeps its depth.
  function automatic int tree_entry(int code);
    return code < BodyDepth ? code : code - ReadCodes / 2;
  endfunction

  always_comb begin
    for (int i = 0; i < ReadCodes; i++) begin
      body_read_tree[i] = body[tree_entry(i)];
    end
  end

  assign body_head = body_read_tree[read_pointer];

  always_ff @(posedge clk) begin
    if (head_load) begin
      if (body_count != '0) begin
        out_data <= body_head;
      end else if (push) begin
        out_data <= in_data;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < BodyDepth; i++) begin
      if (body_write && write_pointer == PointerWidth'(i)) begin
        body[i] <= in_data;
      end
    end
  end

  // ===========================================================================
  // Pointers and levels
  // ===========================================================================

  function automatic logic [PointerWidth-1:0] advance(input logic [PointerWidth-1:0] pointer);
    return pointer == PointerWidth'(BodyDepth - 1) ? '0 : pointer + 1'b1;
  endfunction

  assign count_next = count + CountWidth'(push) - CountWidth'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      body_count    <= '0;
      count         <= '0;
      out_valid     <= 1'b0;
      in_ready      <= 1'b0;
    end else begin
      if (body_write) begin
        write_pointer <= advance(write_pointer);
      end
      if (body_read) begin
        read_pointer <= advance(read_pointer);
      end
      body_count <= body_count + BodyCountWidth'(body_write) - BodyCountWidth'(body_read);
      count      <= count_next;
      out_valid  <= count_next != '0;
      in_ready   <= count_next != CountWidth'(DEPTH);
    end
  end

endmodule
