// =============================================================================
// sch_ram_sp_tb.sv : RAM wrapper testbench with reference array
// =============================================================================

module sch_ram_sp_tb #(
    parameter int WIDTH      = 8,
    parameter int DEPTH      = 16,
    parameter int OPERATIONS = 20000
);

  localparam int AddrWidth = $clog2(DEPTH);
  localparam int PhaseCycles = 300;
  localparam int HotWords = 4;
  localparam int ErrorLimit = 10;
  localparam int CycleLimit = 4 * OPERATIONS + 4 * DEPTH + 1000;

  logic                 clk;
  logic                 en;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    WIDTH-1:0] wdata;
  logic [    WIDTH-1:0] rdata;

  sch_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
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
      $display("FAIL sch_ram_sp_tb: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Reference array and checks
  // ===========================================================================

  logic        [    WIDTH-1:0] reference               [DEPTH];
  bit                          written                 [DEPTH];
  logic        [    WIDTH-1:0] held;
  bit                          held_known = 1'b0;
  bit                          held_taken = 1'b1;
  bit                          read_seen = 1'b0;
  bit                          wrote_since_read = 1'b0;
  bit                          wrote_read_word = 1'b0;
  logic        [AddrWidth-1:0] read_addr;
  int unsigned                 errors = 0;
  int unsigned                 writes = 0;
  int unsigned                 reads = 0;
  int unsigned                 checked_reads = 0;
  int unsigned                 held_checks = 0;
  int unsigned                 held_over_writes = 0;
  int unsigned                 held_over_own_word = 0;

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_ram_sp_tb: cycle %0d: %s", cycle, message);
    $error("%s", message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "too many errors");
    end
  endtask

  // Runs just after a rising edge on the values the edge sampled. rdata then
  // still shows the result of the reads before this edge.
  task automatic sample ();
    if (read_seen) begin
      if (!held_taken) begin
        held_taken = 1'b1;
        if (held_known) begin
          checked_reads++;
          if (rdata !== held) begin
            fail($sformatf("read data %h, expected %h", rdata, held));
          end
        end
        held = rdata;
      end else begin
        held_checks++;
        if (wrote_since_read) begin
          held_over_writes++;
        end
        if (wrote_read_word) begin
          held_over_own_word++;
        end
        if (rdata !== held) begin
          fail($sformatf("read data changed from %h to %h without a read", held, rdata));
        end
      end
    end

    if (en === 1'b1 && we === 1'b1) begin
      reference[addr] = wdata;
      written[addr]   = 1'b1;
      writes++;
      wrote_since_read = 1'b1;
      if (read_seen && addr == read_addr && wdata !== held) begin
        wrote_read_word = 1'b1;
      end
    end else if (en === 1'b1) begin
      held             = reference[addr];
      held_known       = written[addr];
      held_taken       = 1'b0;
      read_seen        = 1'b1;
      wrote_since_read = 1'b0;
      wrote_read_word  = 1'b0;
      read_addr        = addr;
      reads++;
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned                 seed;
  int unsigned                 enable_percent;
  int unsigned                 write_percent;
  int unsigned                 hot_percent;
  logic        [AddrWidth-1:0] hot            [HotWords];

  function automatic logic [WIDTH-1:0] random_data();
    logic [127:0] bits;
    bits = {$urandom(), $urandom(), $urandom(), $urandom()};
    return bits[WIDTH-1:0];
  endfunction

  function automatic logic [AddrWidth-1:0] random_address();
    return AddrWidth'($urandom() % DEPTH);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  task automatic new_phase();
    for (int i = 0; i < HotWords; i++) begin
      hot[i] = random_address();
    end
    case ($urandom() % 5)
      0: begin
        enable_percent = 100;
        write_percent  = 50;
        hot_percent    = 80;
      end
      1: begin
        enable_percent = 90;
        write_percent  = 10;
        hot_percent    = 20;
      end
      2: begin
        enable_percent = 20;
        write_percent  = 50;
        hot_percent    = 50;
      end
      3: begin
        enable_percent = 100;
        write_percent  = 90;
        hot_percent    = 10;
      end
      default: begin
        enable_percent = 60;
        write_percent  = 40;
        hot_percent    = 50;
      end
    endcase
  endtask

  // Runs on the falling edge. we, addr and wdata also move while en is low.
  task automatic drive();
    en    = chance(enable_percent);
    we    = chance(write_percent);
    addr  = chance(hot_percent) ? hot[$urandom()%HotWords] : random_address();
    wdata = random_data();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("START sch_ram_sp_tb: WIDTH %0d DEPTH %0d seed %0d", WIDTH, DEPTH, seed);

    en    = 1'b0;
    we    = 1'b0;
    addr  = '0;
    wdata = '0;

    // reads of the unwritten array first, then a full write pass
    for (int word = 0; word < DEPTH && word < 64; word++) begin
      @(posedge clk);
      sample ();
      @(negedge clk);
      en   = 1'b1;
      we   = 1'b0;
      addr = AddrWidth'(word);
    end
    for (int word = 0; word < DEPTH; word++) begin
      @(posedge clk);
      sample ();
      @(negedge clk);
      en    = 1'b1;
      we    = 1'b1;
      addr  = AddrWidth'(word);
      wdata = random_data();
    end

    // The read data must hold through writes, also of the word just read and
    // in the clock right after the read, and through idle clocks. A macro
    // whose read enable were set with the write would show the written word.
    for (int round = 0; round < 64; round++) begin
      @(posedge clk);
      sample ();
      @(negedge clk);
      en   = 1'b1;
      we   = 1'b0;
      addr = random_address();
      for (int step = 0; step < 4; step++) begin
        @(posedge clk);
        sample ();
        @(negedge clk);
        en    = step != 2;
        we    = 1'b1;
        addr  = step == 1 ? random_address() : read_addr;
        wdata = ~reference[read_addr];
      end
    end

    new_phase();
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      @(posedge clk);
      sample ();
      if (operation % PhaseCycles == 0) begin
        new_phase();
      end
      @(negedge clk);
      drive();
    end
    @(posedge clk);
    sample ();

    if (checked_reads < OPERATIONS / 10 || held_over_writes == 0 || held_over_own_word < 64) begin
      fail($sformatf(
           "stimulus too weak: %0d checked reads, %0d holds over writes, %0d over writes of the word read",
           checked_reads,
           held_over_writes,
           held_over_own_word
           ));
    end
    if (errors == 0) begin
      $display(
          "PASS sch_ram_sp_tb: %0d writes, %0d reads, %0d checked, %0d hold checks, %0d over writes of the word read",
          writes, reads, checked_reads, held_checks, held_over_own_word);
    end else begin
      $display("FAIL sch_ram_sp_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
