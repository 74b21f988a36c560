// =============================================================================
// sch_fifo_tb.sv : FIFO testbench with reference queue
// =============================================================================

module sch_fifo_tb #(
    parameter int WIDTH     = 8,
    parameter int DEPTH     = 4,
    parameter int TRANSFERS = 20000
);

  localparam int CountWidth = $clog2(DEPTH + 1);
  localparam int PhaseCycles = 400;
  localparam int ResetOdds = 5000;
  localparam int ErrorLimit = 10;
  localparam int CycleLimit = 40 * TRANSFERS + 1000;

  logic                  clk;
  logic                  rst_n;
  logic                  in_valid;
  logic                  in_ready;
  logic [     WIDTH-1:0] in_data;
  logic                  out_valid;
  logic                  out_ready;
  logic [     WIDTH-1:0] out_data;
  logic [CountWidth-1:0] count;

  sch_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= CycleLimit) begin
      $display("FAIL sch_fifo_tb: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Reference queue and checks
  // ===========================================================================

  logic        [WIDTH-1:0] expected         [$];
  logic                    was_reset;
  logic                    armed = 1'b0;
  int unsigned             errors = 0;
  int unsigned             pushes = 0;
  int unsigned             pops = 0;
  int unsigned             resets = 0;
  int unsigned             full_cycles = 0;
  int unsigned             both_cycles = 0;
  int unsigned             first_offers = 0;
  logic                    first_cycle;

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_fifo_tb: cycle %0d: %s", cycle, message);
    $error("%s", message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "too many errors");
    end
  endtask

  // Runs just after a rising edge on the values the edge sampled.
  task automatic sample ();
    logic push;
    logic pop;
    logic expect_ready;

    if (!armed) begin
      armed     = 1'b1;
      was_reset = !rst_n;
      expected.delete();
      return;
    end

    if (was_reset) begin
      if (out_valid !== 1'b0 || in_ready !== 1'b0 || count !== '0) begin
        fail($sformatf(
             "outputs not clear in reset: valid %b ready %b count %0d", out_valid, in_ready, count
             ));
      end
    end else begin
      expect_ready = expected.size() < DEPTH;
      if (in_ready !== expect_ready) begin
        fail($sformatf("in_ready %b with %0d entries", in_ready, expected.size()));
      end
      if (out_valid !== (expected.size() != 0)) begin
        fail($sformatf("out_valid %b with %0d entries", out_valid, expected.size()));
      end
      if (count !== CountWidth'(expected.size())) begin
        fail($sformatf("count %0d with %0d entries", count, expected.size()));
      end
    end

    if (!rst_n) begin
      was_reset = 1'b1;
      expected.delete();
      return;
    end

    push = in_valid && in_ready;
    pop  = out_valid && out_ready;
    if (in_valid && first_cycle) begin
      first_offers++;
    end
    if (pop) begin
      if (expected.size() == 0) begin
        fail("pop from an empty reference");
      end else if (out_data !== expected[0]) begin
        fail($sformatf("out_data %h, expected %h", out_data, expected[0]));
        void'(expected.pop_front());
      end else begin
        void'(expected.pop_front());
      end
      pops++;
    end
    if (push) begin
      expected.push_back(in_data);
      pushes++;
    end
    if (expected.size() == DEPTH) begin
      full_cycles++;
    end
    if (push && pop) begin
      both_cycles++;
    end
    was_reset = 1'b0;
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned seed;
  int unsigned push_percent;
  int unsigned pop_percent;
  int unsigned reset_left;

  function automatic logic [WIDTH-1:0] random_data();
    logic [127:0] bits;
    bits = {$urandom(), $urandom(), $urandom(), $urandom()};
    return bits[WIDTH-1:0];
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  task automatic new_phase();
    case ($urandom() % 6)
      0: begin
        push_percent = 90;
        pop_percent  = 20;
      end
      1: begin
        push_percent = 20;
        pop_percent  = 90;
      end
      2: begin
        push_percent = 100;
        pop_percent  = 100;
      end
      3: begin
        push_percent = 100;
        pop_percent  = 0;
      end
      4: begin
        push_percent = 0;
        pop_percent  = 100;
      end
      default: begin
        push_percent = 50;
        pop_percent  = 50;
      end
    endcase
  endtask

  // Runs on the falling edge. Data is held while valid waits for ready.
  task automatic drive(input logic accepted);
    first_cycle = 1'b0;
    if (reset_left != 0) begin
      reset_left--;
      rst_n    = 1'b0;
      in_valid = chance(50);
      in_data  = random_data();
      if (reset_left == 0) begin
        // offer a word in the first cycle out of reset
        rst_n       = 1'b1;
        in_valid    = 1'b1;
        first_cycle = 1'b1;
      end
    end else if ($urandom() % ResetOdds == 0) begin
      reset_left = 1 + $urandom() % 3;
      rst_n      = 1'b0;
      resets++;
    end else if (!in_valid || accepted) begin
      in_valid = chance(push_percent);
      in_data  = random_data();
    end
    out_ready = chance(pop_percent);
  endtask

  initial begin
    logic accepted;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("START sch_fifo_tb: WIDTH %0d DEPTH %0d seed %0d", WIDTH, DEPTH, seed);

    rst_n      = 1'b0;
    in_valid   = 1'b0;
    in_data    = '0;
    out_ready  = 1'b0;
    reset_left = 3;
    new_phase();

    while (pops < TRANSFERS) begin
      @(posedge clk);
      accepted = in_valid && in_ready;
      sample ();
      if (cycle % PhaseCycles == 0) begin
        new_phase();
      end
      @(negedge clk);
      drive(accepted);
    end

    if (full_cycles == 0 || both_cycles == 0 || resets == 0 || first_offers == 0) begin
      fail($sformatf(
           "stimulus too weak: %0d full, %0d push+pop, %0d resets, %0d first",
           full_cycles,
           both_cycles,
           resets,
           first_offers
           ));
    end
    if (errors == 0) begin
      $display("PASS sch_fifo_tb: %0d pushes, %0d pops, %0d resets, %0d cycles full", pushes, pops,
               resets, full_cycles);
    end else begin
      $display("FAIL sch_fifo_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
