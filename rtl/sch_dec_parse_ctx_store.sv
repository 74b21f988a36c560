// =============================================================================
// sch_dec_parse_ctx_store.sv : demux slice contexts in banks over one SRAM
// =============================================================================

module sch_dec_parse_ctx_store
  import sch_pkg::*;
  import sch_dec_parse_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 frame_init,
    input  logic                 active,
    input  logic [SliceColW-1:0] spr,
    input  logic [SliceColW-1:0] col,
    input  logic [SliceColW-1:0] lookup_col,
    output logic                 found,
    output ctx_t                 lookup_ctx,
    input  logic                 write,
    input  logic                 write_last,
    input  ctx_t                 write_ctx
);

  localparam int Banks = 3;
  localparam int BankW = 2;
  localparam int Targets = 3;
  localparam int Width = $bits(ctx_t);
  localparam int RamWordW = 64;
  localparam int Words = (Width + RamWordW - 1) / RamWordW;
  localparam int WordIndexW = $clog2(Words);
  localparam int PaddedW = Words * RamWordW;
  localparam int Columns = 2 ** SliceColW;
  localparam int RamDepth = Columns * 2 ** WordIndexW;
  localparam int RamAddrW = SliceColW + WordIndexW;

  typedef enum logic [1:0] {
    EngineIdle,
    EngineWrite,
    EngineRead
  } engine_e;

  // ===========================================================================
  // Banks and lookup
  // ===========================================================================

  ctx_t [  Banks-1:0]                bank;
  logic [  Banks-1:0][SliceColW-1:0] home;
  logic [  Banks-1:0]                ready;
  logic [  Banks-1:0]                live;
  logic [Columns-1:0]                open;
  logic [  Banks-1:0]                hit;
  logic [  Banks-1:0]                write_hit;

  always_comb begin
    lookup_ctx = '0;
    for (int b = 0; b < Banks; b++) begin
      hit[b]       = ready[b] && home[b] == lookup_col;
      write_hit[b] = ready[b] && home[b] == col;
      if (hit[b]) begin
        lookup_ctx = lookup_ctx | bank[b];
      end
    end
  end

  assign found = |hit;

  // ===========================================================================
  // Prefetch targets
  // ===========================================================================

  // The running column, the next one and the one after it are held in banks.
  logic [  Targets-1:0][SliceColW-1:0] target_col;
  logic [  Targets-1:0]                have;
  logic [    Banks-1:0]                eligible;
  logic                                need;
  logic [SliceColW-1:0]                target;
  logic [    BankW-1:0]                victim;
  logic                                victim_live;
  logic [SliceColW-1:0]                victim_home;
  logic                                target_open;

  function automatic logic [SliceColW-1:0] next_col(logic [SliceColW-1:0] from,
                                                    logic [SliceColW-1:0] count);
    return (from + 1'b1 >= count) ? '0 : from + 1'b1;
  endfunction

  assign target_col[0] = col;
  assign target_col[1] = next_col(col, spr);
  assign target_col[2] = next_col(next_col(col, spr), spr);

  always_comb begin
    have     = '0;
    eligible = '1;
    for (int t = 0; t < Targets; t++) begin
      for (int b = 0; b < Banks; b++) begin
        if (ready[b] && home[b] == target_col[t]) begin
          have[t]     = 1'b1;
          eligible[b] = 1'b0;
        end
      end
    end
    need   = active && !(&have);
    target = target_col[Targets-1];
    for (int t = Targets - 1; t >= 0; t--) begin
      if (!have[t]) begin
        target = target_col[t];
      end
    end
  end

  // empty banks first, then clean ones, then any
  always_comb begin
    victim = '0;
    for (int b = Banks - 1; b >= 0; b--) begin
      if (eligible[b]) begin
        victim = BankW'(b);
      end
    end
    for (int b = Banks - 1; b >= 0; b--) begin
      if (eligible[b] && !live[b]) begin
        victim = BankW'(b);
      end
    end
    for (int b = Banks - 1; b >= 0; b--) begin
      if (eligible[b] && !ready[b]) begin
        victim = BankW'(b);
      end
    end
    victim_live = 1'b0;
    victim_home = '0;
    for (int b = 0; b < Banks; b++) begin
      if (victim == BankW'(b)) begin
        victim_live = ready[b] && live[b];
        victim_home = home[b];
      end
    end
  end

  assign target_open = open[target];

  // ===========================================================================
  // Write-back and load engine
  // ===========================================================================

  engine_e                  engine;
  logic                     start;
  logic    [     BankW-1:0] job_bank;
  logic    [ SliceColW-1:0] job_col;
  logic    [ SliceColW-1:0] job_home;
  logic                     job_read;
  logic    [WordIndexW-1:0] index;
  logic                     last_word;
  logic                     capture;
  logic    [WordIndexW-1:0] capture_index;
  logic                     finish;
  logic                     ram_en;
  logic                     ram_we;
  logic    [  RamAddrW-1:0] ram_addr;
  logic    [  RamWordW-1:0] ram_wdata;
  logic    [  RamWordW-1:0] ram_rdata;
  logic    [   PaddedW-1:0] job_padded;

  // The last read word lands one clock after the engine goes idle, so a new
  // job waits for that capture before it picks a victim.
  assign start = engine == EngineIdle && !capture && need && |eligible;
  assign last_word = index == WordIndexW'(Words - 1);
  assign finish = (engine == EngineWrite && last_word && !job_read)
               || (capture && capture_index == WordIndexW'(Words - 1));

  always_ff @(posedge clk) begin
    if (!rst_n || frame_init) begin
      engine  <= EngineIdle;
      index   <= '0;
      capture <= 1'b0;
    end else begin
      capture <= engine == EngineRead;
      case (engine)
        EngineIdle: begin
          index <= '0;
          if (start && victim_live) begin
            engine <= EngineWrite;
          end else if (start && target_open) begin
            engine <= EngineRead;
          end
        end
        EngineWrite: begin
          index <= last_word ? '0 : index + 1'b1;
          if (last_word) begin
            engine <= job_read ? EngineRead : EngineIdle;
          end
        end
        EngineRead: begin
          index <= last_word ? '0 : index + 1'b1;
          if (last_word) begin
            engine <= EngineIdle;
          end
        end
        default: engine <= EngineIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    capture_index <= index;
    if (start) begin
      job_bank <= victim;
      job_col  <= target;
      job_home <= victim_home;
      job_read <= target_open;
    end
  end

  assign ram_en   = engine != EngineIdle;
  assign ram_we   = engine == EngineWrite;
  assign ram_addr = {(engine == EngineWrite) ? job_home : job_col, index};

  // The padding of the last word is never stored.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PaddedW-1:0] loaded;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    job_padded = '0;
    for (int b = 0; b < Banks; b++) begin
      if (job_bank == BankW'(b)) begin
        job_padded = PaddedW'(bank[b]);
      end
    end
    ram_wdata = '0;
    loaded    = job_padded;
    for (int k = 0; k < Words; k++) begin
      if (index == WordIndexW'(k)) begin
        ram_wdata = job_padded[k*RamWordW+:RamWordW];
      end
      if (capture_index == WordIndexW'(k)) begin
        loaded[k*RamWordW+:RamWordW] = ram_rdata;
      end
    end
  end

  sch_ram_sp #(
      .WIDTH(RamWordW),
      .DEPTH(RamDepth)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ===========================================================================
  // Bank state
  // ===========================================================================

  // A job with nothing to write or read takes over its bank at once.
  logic quick;

  assign quick = start && !victim_live && !target_open;

  always_ff @(posedge clk) begin
    if (!rst_n || frame_init) begin
      ready <= '0;
      live  <= '0;
      open  <= '0;
    end else begin
      if (write) begin
        open[col] <= !write_last;
      end
      for (int b = 0; b < Banks; b++) begin
        if (write && write_hit[b]) begin
          live[b] <= !write_last;
        end
        if (start && victim == BankW'(b)) begin
          ready[b] <= quick;
          live[b]  <= 1'b0;
        end
        if (finish && job_bank == BankW'(b)) begin
          ready[b] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < Banks; b++) begin
      if (start && victim == BankW'(b)) begin
        home[b] <= target;
      end
      if (write && write_hit[b]) begin
        bank[b] <= write_ctx;
      end else if (capture && job_bank == BankW'(b)) begin
        bank[b] <= loaded[Width-1:0];
      end
    end
  end

endmodule
