// =============================================================================
// sch_mux_context.sv : per-slice context banks over one SRAM
// =============================================================================

module sch_mux_context
  import sch_pkg::*;
  import sch_mux_pkg::*;
#(
    parameter int WIDTH = 530
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [SliceColW-1:0] first_col,
    input  logic [SliceColW-1:0] last_col,
    input  logic                 held,
    input  logic [SliceColW-1:0] held_col,
    input  logic                 fire,
    input  logic                 segment_start,
    input  logic                 segment_end,
    input  logic                 slice_end,
    input  logic                 frame_end,
    input  logic [    WIDTH-1:0] updated,
    output logic                 found,
    output logic [    WIDTH-1:0] current
);

  localparam int Banks = 3;
  localparam int BankW = 2;
  localparam int RamWordW = 64;
  localparam int Words = (WIDTH + RamWordW - 1) / RamWordW;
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

  logic [  Banks-1:0][    WIDTH-1:0] bank;
  logic [  Banks-1:0][SliceColW-1:0] home;
  logic [  Banks-1:0]                ready;
  logic [  Banks-1:0]                live;
  logic [Columns-1:0]                open;
  logic [  Banks-1:0]                hit;

  always_comb begin
    current = '0;
    for (int b = 0; b < Banks; b++) begin
      hit[b] = held && ready[b] && home[b] == held_col;
      if (hit[b]) begin
        current = current | bank[b];
      end
    end
  end

  assign found = |hit;

  // ===========================================================================
  // Running segment
  // ===========================================================================

  logic                 run_valid;
  logic                 run_open;
  logic [SliceColW-1:0] run_col;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_valid <= 1'b0;
      run_open  <= 1'b0;
    end else if (fire) begin
      run_valid <= !frame_end;
      if (segment_end) begin
        run_open <= 1'b0;
      end else if (segment_start) begin
        run_open <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      run_col <= held_col;
    end
  end

  // ===========================================================================
  // Prefetch targets
  // ===========================================================================

  function automatic logic [SliceColW-1:0] next_col(logic [SliceColW-1:0] col);
    return (col == last_col) ? first_col : col + 1'b1;
  endfunction

  logic                 demand;
  logic [SliceColW-1:0] anchor;
  logic [SliceColW-1:0] target_near;
  logic [SliceColW-1:0] target_far;
  logic                 have_near;
  logic                 have_far;
  logic [    Banks-1:0] keep;
  logic [    Banks-1:0] eligible;
  logic                 need;
  logic [SliceColW-1:0] target;
  logic [    BankW-1:0] victim;

  // A held step that finds no bank steers the prefetch to its own column.
  assign demand = held && !found;

  always_comb begin
    if (demand) begin
      anchor = held_col;
    end else if (run_valid) begin
      anchor = next_col(run_col);
    end else begin
      anchor = first_col;
    end
    target_near = anchor;
    target_far  = next_col(anchor);
  end

  always_comb begin
    have_near = 1'b0;
    have_far  = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      if (ready[b] && home[b] == target_near) have_near = 1'b1;
      if (ready[b] && home[b] == target_far) have_far = 1'b1;
      keep[b] = hit[b] || (run_open && ready[b] && home[b] == run_col);
      eligible[b] = !keep[b] && !(ready[b] && (home[b] == target_near || home[b] == target_far));
    end
    need   = !have_near || !have_far;
    target = have_near ? target_far : target_near;
  end

  logic                 victim_live;
  logic [SliceColW-1:0] victim_home;
  logic                 target_open;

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
        victim_live = live[b];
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

  logic    [     Banks-1:0] job_owner;

  // bank that a running job writes back or loads
  always_comb begin
    job_owner = '0;
    if (engine != EngineIdle || capture) begin
      job_owner[job_bank] = 1'b1;
    end
  end

  assign start = engine == EngineIdle && !capture && need && |eligible;
  assign last_word = index == WordIndexW'(Words - 1);
  assign finish    = (engine == EngineWrite && last_word && !job_read) ||
      (capture && capture_index == WordIndexW'(Words - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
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

  // The last read word lands one clock after the engine goes idle, so a new
  // job waits for that capture before it picks a victim.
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
    if (!rst_n) begin
      ready <= '0;
      live  <= '0;
      open  <= '0;
    end else begin
      if (fire) begin
        open[held_col] <= !slice_end;
      end
      for (int b = 0; b < Banks; b++) begin
        if (fire && hit[b]) begin
          live[b] <= !slice_end;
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
      if (fire && hit[b]) begin
        bank[b] <= updated;
      end else if (capture && job_bank == BankW'(b)) begin
        bank[b] <= loaded[WIDTH-1:0];
      end
    end
  end

endmodule
