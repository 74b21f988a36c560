// =============================================================================
// sch_dec_parse_rate_env_chk.sv : parser behaviour the rate-control proof assumes
// =============================================================================

// The two-copy proof of the rate control assumes these of the parser around
// it. They are checked from the first reset on, in reset clocks as well.
module sch_dec_parse_rate_env_chk
  import sch_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 frame_init,
    input logic                 fire,
    input logic [          1:0] step,
    input logic                 ahead_ready,
    input logic                 k_read,
    input logic                 k_write,
    input logic                 look_valid,
    input logic                 look_first,
    input logic [SliceColW-1:0] look_col
);

  localparam int Cols = 2 ** SliceColW;

  logic            armed = 1'b0;
  logic            pending;
  logic [Cols-1:0] opened;

  // slice columns whose count has started since the frame start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed   <= 1'b1;
      pending <= 1'b1;
      opened  <= '0;
    end else if (frame_init) begin
      pending <= 1'b0;
      opened  <= Cols'(1);
    end else if (look_valid && look_first) begin
      opened[look_col] <= 1'b1;
    end
  end

  a_ready_at_step3 :
  assert property (@(posedge clk) armed && fire && step == 2'd3 |-> ahead_ready)
  else $error("%m: step 3 before the look-ahead is ready");

  a_port_shared :
  assert property (@(posedge clk) armed |-> !(k_read && k_write))
  else $error("%m: k store read and written in one clock");

  a_column_started :
  assert property (@(posedge clk) armed && rst_n && !pending && look_valid && !look_first
                   |-> opened[look_col])
  else $error("%m: count of slice column %0d read before the column started", look_col);

endmodule

bind sch_dec_parse_rate sch_dec_parse_rate_env_chk u_sch_dec_parse_rate_env_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .frame_init (frame_init),
    .fire       (fire),
    .step       (step),
    .ahead_ready(ahead_ready),
    .k_read     (k_read),
    .k_write    (k_write),
    .look_valid (look_valid),
    .look_first (look_first),
    .look_col   (look_col)
);
