// =============================================================================
// sch_mux_tb.sv : mux testbench with frame memory and format reference
// =============================================================================

module sch_mux_tb
  import sch_pkg::*;
  import sch_mux_tb_pkg::*;
#(
    parameter int SCENARIO      = 0,
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter int FRAMES        = 4,
    parameter int BALANCE_DEPTH = 24,
    parameter int HEADER_DEPTH  = 8,
    parameter int SEGMENT_DEPTH = 8,
    parameter int ZERO_DEPTH    = 256
);

  localparam int ScenarioRandom = 0;
  localparam int ScenarioNarrow = 1;
  localparam int ScenarioLong = 2;
  localparam int ScenarioTiny = 3;
  localparam int ScenarioReset = 4;
  localparam int ScenarioLarge = 5;
  localparam int ScenarioBackToBack = 6;
  localparam int ScenarioNarrow8 = 7;
  localparam int ScenarioSkew = 8;
  localparam int ScenarioOverrun = 9;
  localparam int ScenarioRows = 10;
  localparam int ScenarioContext = 11;
  localparam int ScenarioContextReset = 12;
  localparam int ScenarioChroma = 13;
  localparam int ScenarioChromaShort = 14;
  localparam int ScenarioZeroPace = 15;
  localparam int ScenarioChromaMinHeader = 16;
  localparam int ScenarioFillReset = 17;

  localparam int ErrorLimit = 10;
  localparam int QuietLimit = 20000;
  localparam int PhaseCycles = 300;

  logic clk;
  logic rst_n;

  sch_step_if step_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if cfg_if ();
  sch_wr_if wr_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sch_mux #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT),
      .BALANCE_DEPTH(BALANCE_DEPTH),
      .HEADER_DEPTH (HEADER_DEPTH),
      .SEGMENT_DEPTH(SEGMENT_DEPTH),
      .ZERO_DEPTH   (ZERO_DEPTH)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step_if),
      .cfg  (cfg_if),
      .wr   (wr_if)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  int unsigned cycle = 0;
  int unsigned quiet = 0;
  int unsigned errors = 0;
  int unsigned seed;

  function automatic void fail(input string message);
    errors++;
    $display("FAIL sch_mux_tb: cycle %0d: %s", cycle, message);
    $error("%s", message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  function automatic int max_int(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  // ===========================================================================
  // Frames
  // ===========================================================================

  int drive_frame = 0;
  int step_pointer = 0;
  int reset_left = 0;
  int resets = 0;
  int first_offers = 0;
  int cmd_percent = 100;
  int w_percent = 100;
  int gap_percent = 0;
  int reset_odds = 0;
  bit reset_armed = 1'b0;
  bit fill_armed = 1'b0;
  bit offer_first = 1'b0;

  class frame_plan;
    geometry geo;
    slice_plan slices[];
    int step_slice[$];
    int step_block[$];
    int step_index[$];
    int number;

    int starved;

    function new(geometry geo, mixture mix, int number, int excess);
      this.geo = geo;
      this.number = number;
      starved = 0;
      slices = new[geo.slices()];
      foreach (slices[s]) begin
        slices[s] = new();
        slices[s].plan(geo, geo.blocks_of(s % geo.spr), mix, excess);
        if (!slices[s].reference(geo)) begin
          if (excess == 0) $fatal(1, "stimulus breaks the budget rule in slice %0d", s);
          starved++;
        end
      end
      for (int r = 0; r < geo.sr; r++) begin
        for (int block_row = 0; block_row < geo.slice_h / 2; block_row++) begin
          for (int c = 0; c < geo.spr; c++) begin
            for (int x = 0; x < geo.blocks_across(c); x++) begin
              for (int g = 0; g < 4; g++) begin
                step_slice.push_back(r * geo.spr + c);
                step_block.push_back(block_row * geo.blocks_across(c) + x);
                step_index.push_back(g);
              end
            end
          end
        end
      end
    endfunction
  endclass

  frame_plan frames[$];
  region regions[];
  int frames_made = 0;
  int starved_slices = 0;
  int frames_done = 0;

  function automatic geometry pick_geometry();
    geometry geo;
    int depth;
    int bpp;
    int slice_w;
    int slice_h;
    int spr;
    int last_w;
    int sr;
    bit ten = SCH_HAS_10BIT && chance(40);
    depth = ten ? 10 : 8;
    bpp = ten ? 10 : (chance(50) ? 6 : 8);
    slice_w = 64 + 8 * $urandom_range(12);
    slice_h = 2 * $urandom_range(4, 1);
    spr = chance(30) ? $urandom_range(30, 10) : $urandom_range(6, 1);
    last_w = 8 * $urandom_range(slice_w / 8, 1);
    sr = $urandom_range(2, 1);
    case (SCENARIO)
      ScenarioNarrow: begin
        depth = 10;
        bpp = 10;
        slice_w = 64;
        slice_h = (frames_made % 2 == 0) ? 4 : 8;
        spr = 30;
        last_w = 64;
        sr = 1;
      end
      ScenarioNarrow8: begin
        depth = 8;
        bpp = 6;
        slice_w = 64;
        slice_h = 6;
        spr = 30;
        last_w = 64;
        sr = 1;
      end
      ScenarioLong: begin
        // every other frame ends a slice in every segment at a high data rate
        slice_w = (frames_made % 2 == 0) ? 64 : 256;
        slice_h = (frames_made % 2 == 0) ? 32 : 2;
        spr = (frames_made % 2 == 0) ? $urandom_range(3, 1) : $urandom_range(7, 4);
        last_w = 8 * $urandom_range(slice_w / 8, 1);
        sr = 1;
      end
      ScenarioTiny: begin
        slice_w = 64;
        slice_h = 2;
        spr = $urandom_range(30, 1);
        sr = $urandom_range(3, 1);
      end
      ScenarioLarge: begin
        slice_w = (frames_made == 0) ? 480 : 256;
        slice_h = (frames_made == 0) ? 108 : 64;
        spr = 1;
        last_w = slice_w;
        sr = 1;
      end
      ScenarioSkew: begin
        slice_w = 256;
        slice_h = 4;
        spr = 2;
        last_w = 8 * $urandom_range(32, 1);
        sr = 1;
      end
      ScenarioRows: begin
        // one slice per row, far narrower than SLICE_W, so zero fills dominate
        depth = 8;
        bpp = 6;
        slice_w = 232;
        slice_h = 2 * $urandom_range(3, 1);
        spr = 1;
        last_w = 64;
        sr = 30;
      end
      ScenarioContext, ScenarioContextReset: begin
        // every count of slices per row in turn, a narrow last slice, several
        // segments per slice
        depth = 10;
        bpp = 10;
        slice_w = 64;
        slice_h = 2 * $urandom_range(4, 2);
        spr = frames_made % 30 + 1;
        last_w = 8 * $urandom_range(8, 1);
        sr = $urandom_range(2, 1);
      end
      ScenarioChroma, ScenarioChromaShort, ScenarioChromaMinHeader: begin
        // wide slices whose early blocks put the largest chunk into Co
        depth = 10;
        bpp = 10;
        slice_w = 960;
        slice_h = 2;
        spr = 2;
        last_w = 960;
        sr = 2;
      end
      ScenarioZeroPace: begin
        // wide slices that code to little beside an 8-pixel last slice, so
        // that zero fills queue up while data still arrives
        depth = 10;
        bpp = 10;
        slice_w = 1912;
        slice_h = 2;
        spr = 2;
        last_w = 8;
        sr = 3;
      end
      ScenarioOverrun: begin
        slice_w = 64 + 8 * $urandom_range(4);
        slice_h = 2;
        spr = $urandom_range(4, 1);
        sr = $urandom_range(2, 1);
      end
      ScenarioBackToBack: begin
        slice_w = 64;
        slice_h = 4;
        spr = 4;
        last_w = 24;
        sr = 2;
      end
      ScenarioFillReset: begin
        // one slice per row that codes to little, so that every row ends in
        // a long zero fill
        depth = 8;
        bpp = 8;
        slice_w = 104;
        slice_h = 8;
        spr = 1;
        last_w = 104;
        sr = $urandom_range(2, 1);
      end
      default: ;
    endcase
    // frames are 64 to 1920 pixels wide
    if (last_w > slice_w) last_w = 8 * $urandom_range(slice_w / 8, 1);
    if ((spr - 1) * slice_w + last_w > 1920) spr = (1920 - last_w) / slice_w + 1;
    if ((spr - 1) * slice_w + last_w < 64) last_w = 64 - (spr - 1) * slice_w;
    geo = new(depth, bpp, slice_w, slice_h, (spr - 1) * slice_w + last_w, sr * slice_h);
    return geo;
  endfunction

  function automatic mixture pick_mixture();
    mixture mix = new();
    case (SCENARIO)
      ScenarioNarrow, ScenarioNarrow8, ScenarioContext, ScenarioContextReset: begin
        foreach (mix.weight[p]) mix.weight[p] = 0;
        mix.weight[ProfileTypical] = 1;
        mix.spend = 1.0;
      end
      ScenarioSkew: begin
        foreach (mix.weight[p]) mix.weight[p] = 0;
        mix.weight[ProfileSkewed] = 8;
        mix.weight[ProfileSparse] = 1;
      end
      ScenarioChroma: begin
        foreach (mix.weight[p]) mix.weight[p] = 0;
        mix.weight[ProfileChroma] = 1;
      end
      ScenarioChromaShort: begin
        foreach (mix.weight[p]) mix.weight[p] = 0;
        mix.weight[ProfileChromaShort] = 1;
      end
      ScenarioZeroPace: begin
        foreach (mix.weight[p]) mix.weight[p] = 0;
        mix.weight[ProfileSparse] = 2;
        mix.weight[ProfileTypical] = 1;
        mix.spend = 0.6;
      end
      ScenarioFillReset: begin
        foreach (mix.weight[p]) mix.weight[p] = 0;
        mix.weight[ProfileSparse] = 1;
      end
      ScenarioChromaMinHeader: begin
        foreach (mix.weight[p]) mix.weight[p] = 0;
        mix.weight[ProfileChromaMinHeader] = 1;
      end
      ScenarioOverrun: begin
        foreach (mix.weight[p]) mix.weight[p] = 0;
        mix.weight[ProfileUniform] = 1;
        mix.weight[ProfileMax] = 1;
      end
      ScenarioLong: begin
        foreach (mix.weight[p]) mix.weight[p] = 0;
        mix.weight[ProfileLong] = 6;
        mix.weight[ProfileMax] = 2;
        mix.weight[ProfileSparse] = 1;
      end
      default: begin
        mix.weight[ProfileTypical] = 6;
        mix.weight[ProfileMax] = $urandom_range(2);
        mix.weight[ProfileLong] = $urandom_range(2);
        mix.weight[ProfileSparse] = $urandom_range(3);
        mix.weight[ProfileSkewed] = $urandom_range(3);
        mix.weight[ProfileUniform] = $urandom_range(2);
        mix.weight[ProfileChroma] = $urandom_range(1);
        mix.weight[ProfileChromaShort] = $urandom_range(1);
        mix.weight[ProfileChromaMinHeader] = 0;
        mix.spend = 0.6 + real'($urandom_range(60)) / 100.0;
      end
    endcase
    return mix;
  endfunction

  // Back-to-back frames share one geometry so that regions line up.
  function automatic frame_plan make_frame();
    geometry   geo;
    frame_plan frame;
    if (SCENARIO == ScenarioBackToBack && frames.size() != 0) begin
      geo = frames[frames.size()-1].geo;
    end else begin
      geo = pick_geometry();
    end
    // an overrun stream spends up to twice the budget, past the last slot
    frame = new(geo, pick_mixture(), frames_made, (SCENARIO == ScenarioOverrun) ? geo.budget : 0);
    $display("frame %0d planned: %s, %0d slices out of slots", frames_made, geo.describe(),
             frame.starved);
    frames_made++;
    starved_slices += frame.starved;
    return frame;
  endfunction

  function automatic void show_cfg(geometry geo);
    cfg_if.fmt = '0;
    cfg_if.fmt.frame_w = DimW'(geo.frame_w);
    cfg_if.fmt.frame_h = DimW'(geo.frame_h);
    cfg_if.fmt.slice_w = DimW'(geo.slice_w);
    cfg_if.fmt.slice_h = DimW'(geo.slice_h);
    cfg_if.fmt.depth10 = geo.depth == 10;
    cfg_if.fmt.bpp = 4'(geo.bpp);
    cfg_if.fmt.spr = SliceColW'(geo.spr);
    cfg_if.fmt.last_w = DimW'(geo.last_w);
    cfg_if.fmt.budget = BudgetW'(geo.budget);
    cfg_if.fmt.slice_beats = BeatOffW'(geo.slice_beats);
    cfg_if.fmt.reserve_t = 10'(geo.tail);
    cfg_if.win = '0;
    cfg_if.qpt = '0;
    cfg_if.lambda = '0;
  endfunction

  // ===========================================================================
  // Frame memory and write checks
  // ===========================================================================

  typedef struct {
    sch_wr_cmd_e kind;
    int slice;
    int row;
    int beat;
    int len;
  } command_t;

  typedef struct {
    logic [MemDataW-1:0] data;
    logic [MemStrbW-1:0] strb;
    logic                last;
  } beat_t;

  command_t commands[$];
  beat_t beats[$];
  bit row_ended[];
  int frame_start_cycle = -1;
  int data_beats = 0;
  int zero_beats = 0;
  int data_bursts = 0;
  int empty_beats = 0;
  int step_stalls = 0;
  int steps_taken = 0;
  int heavy_steps = 0;
  real worst_rate = 0.0;

  function automatic void start_checking();
    geometry geo = frames[0].geo;
    if (regions.size() != geo.slices() || (regions.size() != 0 &&
        regions[0].bytes.size() != geo.slice_bytes)) begin
      regions = new[geo.slices()];
      foreach (regions[s]) regions[s] = new(geo.slice_bytes);
    end
    foreach (regions[s]) regions[s].restart();
    row_ended = new[geo.sr];
    frame_start_cycle = -1;
    data_beats = 0;
    zero_beats = 0;
    data_bursts = 0;
    empty_beats = 0;
  endfunction

  function automatic bit place_check(command_t command);
    geometry geo = frames[0].geo;
    if (command.slice >= geo.slices()) begin
      fail($sformatf("command for slice %0d of %0d", command.slice, geo.slices()));
      return 1'b0;
    end
    if (command.row != command.slice / geo.spr) begin
      fail($sformatf("slice %0d sent with row %0d", command.slice, command.row));
    end
    if (row_ended[command.slice/geo.spr]) begin
      fail($sformatf("write to slice %0d after its row end", command.slice));
    end
    if (command.beat + command.len + 1 > geo.slice_beats) begin
      fail($sformatf(
           "burst of slice %0d at beat %0d, %0d beats, runs past %0d",
           command.slice,
           command.beat,
           command.len + 1,
           geo.slice_beats
           ));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void write_byte(int slice, int offset, byte unsigned value);
    byte unsigned final_value = frames[0].slices[slice].expected[offset];
    if (value != final_value) begin
      fail($sformatf(
           "slice %0d byte %0d written %02h, final value %02h", slice, offset, value, final_value));
    end
    regions[slice].bytes[offset]   = value;
    regions[slice].written[offset] = 1'b1;
  endfunction

  function automatic void end_row(int row);
    geometry geo = frames[0].geo;
    if (row >= geo.sr || row_ended[row]) begin
      fail($sformatf("row end for row %0d is unexpected", row));
      return;
    end
    for (int c = 0; c < geo.spr; c++) begin
      int missing = regions[row*geo.spr+c].missing();
      if (missing != 0) begin
        fail($sformatf(
             "row end of row %0d with %0d bytes of slice %0d unwritten",
             row,
             missing,
             row * geo.spr + c
             ));
      end
    end
    row_ended[row] = 1'b1;
  endfunction

  function automatic void end_frame();
    geometry geo = frames[0].geo;
    int wrong = 0;
    real rate;
    foreach (row_ended[r]) begin
      if (!row_ended[r]) fail($sformatf("frame end before the end of row %0d", r));
    end
    foreach (regions[s]) begin
      foreach (regions[s].bytes[b]) begin
        if (!regions[s].written[b] || regions[s].bytes[b] != frames[0].slices[s].expected[b]) begin
          if (wrong < 4) begin
            fail($sformatf(
                 "slice %0d byte %0d holds %02h (written %0b), expected %02h",
                 s,
                 b,
                 regions[s].bytes[b],
                 regions[s].written[b],
                 frames[0].slices[s].expected[b]
                 ));
          end
          wrong++;
        end
      end
    end
    if (wrong != 0) fail($sformatf("%0d bytes differ from the reference image", wrong));
    rate = real'(data_beats + zero_beats) / real'(cycle - frame_start_cycle);
    if (rate > worst_rate) worst_rate = rate;
    $display(
        "frame %0d: %s: %0d cycles, %0d data beats in %0d bursts (%0d empty), %0d zero beats, %.3f beats per clock",
        frames[0].number, geo.describe(), cycle - frame_start_cycle, data_beats, data_bursts,
        empty_beats, zero_beats, rate);
    void'(frames.pop_front());
    if (drive_frame > 0) drive_frame--;
    frames_done++;
    reset_armed = reset_odds != 0;
    fill_armed  = SCENARIO == ScenarioFillReset;
    if (frames.size() != 0) start_checking();
  endfunction

  // Commands are applied in order, each WrData once all its beats are in.
  function automatic void apply_writes();
    while (commands.size() != 0) begin
      command_t command = commands[0];
      if (frames.size() == 0) begin
        fail("write command with no frame in flight");
        void'(commands.pop_front());
        continue;
      end
      case (command.kind)
        WrData: begin
          if (beats.size() < command.len + 1) return;
          data_bursts++;
          if (place_check(command)) begin
            for (int k = 0; k <= command.len; k++) begin
              beat_t beat = beats[k];
              if (beat.last != (k == command.len)) begin
                fail($sformatf("w_last %0b on beat %0d of %0d", beat.last, k, command.len + 1));
              end
              if (beat.strb == '0) empty_beats++;
              for (int j = 0; j < MemStrbW; j++) begin
                if (beat.strb[j]) begin
                  write_byte(command.slice, BeatBytes * (command.beat + k) + j, beat.data[8*j+:8]);
                end
              end
            end
          end
          for (int k = 0; k <= command.len; k++) void'(beats.pop_front());
          data_beats += command.len + 1;
        end
        WrZero: begin
          if (place_check(command)) begin
            for (int k = 0; k < BeatBytes * (command.len + 1); k++) begin
              write_byte(command.slice, BeatBytes * command.beat + k, 8'h00);
            end
          end
          zero_beats += command.len + 1;
        end
        WrRowEnd: end_row(command.row);
        default:  end_frame();
      endcase
      void'(commands.pop_front());
    end
  endfunction

  // ===========================================================================
  // Open slice rows of the memory agent
  // ===========================================================================

  // The agent tracks a few open slice rows. A row opens with its first write
  // and closes a memory round trip after its row mark, and a write that would
  // open one more row waits.
  localparam int AgentRows = 4;
  localparam int AgentRoundTrip = 40;

  int agent_row[$];
  int agent_close[$];
  int agent_waits = 0;

  function automatic bit agent_row_open(int row);
    foreach (agent_row[k]) if (agent_row[k] == row) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit agent_holds();
    bit writes = wr_if.cmd_type == WrData || wr_if.cmd_type == WrZero;
    return wr_if.cmd_valid && writes && !agent_row_open(
        int'(wr_if.cmd_row)
    ) && agent_row.size() >= AgentRows;
  endfunction

  function automatic void agent_track();
    for (int k = agent_row.size() - 1; k >= 0; k--) begin
      if (agent_close[k] >= 0 && int'(cycle) >= agent_close[k]) begin
        agent_row.delete(k);
        agent_close.delete(k);
      end
    end
    if (wr_if.cmd_valid && !wr_if.cmd_ready && agent_holds()) agent_waits++;
    if (wr_if.cmd_valid && wr_if.cmd_ready) begin
      int row = int'(wr_if.cmd_row);
      if ((wr_if.cmd_type == WrData || wr_if.cmd_type == WrZero) && !agent_row_open(row)) begin
        agent_row.push_back(row);
        agent_close.push_back(-1);
      end else if (wr_if.cmd_type == WrRowEnd) begin
        foreach (agent_row[k]) begin
          if (agent_row[k] == row && agent_close[k] < 0)
            agent_close[k] = int'(cycle) + AgentRoundTrip;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Write slots of the memory agent
  // ===========================================================================

  // The agent holds up to four commands in order (its command FIFO and two
  // address stages) and issues each as one burst, or two where it crosses a
  // 4 KB page, while one of its eight slots is free. A slot comes back a
  // memory round trip after the last beat of its burst, one response a clock.
  // The limit rises by one for a command that leaves whole and by one for
  // each response, one clock after the event, as the agent's does.
  localparam int AgentSlots = 8;
  localparam int AgentQueue = 4;
  localparam int AgentStages = 3;
  localparam int PageBeats = 256;
  localparam int SlowLatency = 200;

  typedef struct {
    bit zero;
    bit marker;
    int bursts;
    int beats[2];
    int ready;
  } agent_cmd_t;

  typedef struct {
    bit zero;
    int done;
    int data_end;
  } agent_burst_t;

  agent_cmd_t   agent_queue                    [$];
  agent_burst_t agent_open                     [$];
  int           agent_latency = AgentRoundTrip;
  int           agent_limit = AgentSlots;
  int           agent_w_end = 0;
  int           agent_data_queued = 0;
  int           agent_data_seen = 0;
  int           agent_second = 0;
  int           slot_charge_peak = 0;
  int           zero_slots_peak = 0;
  int           zero_ahead_peak = 0;
  int           data_slot_waits = 0;
  int           zero_at_data_peak = 0;

  function automatic void agent_slots_reset();
    agent_queue.delete();
    agent_open.delete();
    agent_limit = AgentSlots;
    agent_w_end = int'(cycle);
    agent_data_queued = 0;
    agent_data_seen = 0;
    agent_second = 0;
  endfunction

  function automatic int agent_zero_slots();
    int held = 0;
    foreach (agent_open[k]) if (agent_open[k].zero) held++;
    foreach (agent_queue[k]) if (agent_queue[k].zero) held += 2;
    // the second half of a split command that is under way
    if (agent_queue.size() != 0 && agent_queue[0].zero && agent_second != 0) held--;
    return held;
  endfunction

  function automatic void agent_slots_track();
    int returned = 0;
    int zero_held;
    geometry geo = frames.size() != 0 ? frames[0].geo : null;

    if (wr_if.w_valid && wr_if.w_ready) agent_data_seen++;

    // one write response a clock, once its beats are out and the round trip
    // has passed
    foreach (agent_open[k]) begin
      if (agent_open[k].data_end <= agent_data_seen && agent_open[k].done < 0) begin
        agent_open[k].done = int'(cycle) + agent_latency;
      end
    end
    for (int k = 0; k < agent_open.size(); k++) begin
      if (agent_open[k].done >= 0 && agent_open[k].done <= int'(cycle)) begin
        agent_open.delete(k);
        returned++;
        break;
      end
    end

    // issue from the head of the queue
    if (agent_queue.size() != 0 && agent_queue[0].ready <= int'(cycle)) begin
      if (agent_queue[0].marker) begin
        void'(agent_queue.pop_front());
      end else if (agent_open.size() < AgentSlots) begin
        agent_burst_t burst;
        int beats = agent_queue[0].beats[agent_second];
        burst.zero = agent_queue[0].zero;
        burst.done = -1;
        if (burst.zero) begin
          agent_w_end = (agent_w_end > int'(cycle) ? agent_w_end : int'(cycle)) + beats;
          burst.data_end = 0;
          burst.done = agent_w_end + agent_latency;
        end else begin
          agent_data_queued += beats;
          burst.data_end = agent_data_queued;
        end
        agent_open.push_back(burst);
        if (agent_second + 1 == agent_queue[0].bursts) begin
          if (agent_queue[0].bursts == 1) returned++;
          void'(agent_queue.pop_front());
          agent_second = 0;
        end else begin
          agent_second++;
        end
      end else if (!agent_queue[0].zero) begin
        // a data command waits for a slot: count the fills that hold one
        int fills = 0;
        foreach (agent_open[k]) if (agent_open[k].zero) fills++;
        data_slot_waits++;
        if (fills > zero_ahead_peak) zero_ahead_peak = fills;
        if (fills > AgentSlots - int'(u_dut.u_comb.ZeroReserve)) begin
          fail($sformatf("a data burst waits for a slot behind %0d zero fills", fills));
        end
      end else begin
        fail("a zero fill waits for a write slot in the agent");
      end
    end

    // accept a command
    if (wr_if.cmd_valid && wr_if.cmd_ready) begin
      agent_cmd_t command;
      command.marker = !(wr_if.cmd_type == WrData || wr_if.cmd_type == WrZero);
      command.zero = wr_if.cmd_type == WrZero;
      command.ready = int'(cycle) + AgentStages;
      command.bursts = 1;
      command.beats[0] = int'(wr_if.cmd_len) + 1;
      command.beats[1] = 0;
      if (!command.marker && geo != null) begin
        int start = (int'(wr_if.cmd_slice) * geo.slice_beats + int'(wr_if.cmd_beat)) % PageBeats;
        if (start + int'(wr_if.cmd_len) >= PageBeats) begin
          command.bursts   = 2;
          command.beats[0] = PageBeats - start;
          command.beats[1] = int'(wr_if.cmd_len) + 1 - command.beats[0];
        end
      end
      if (!command.marker && !command.zero && agent_zero_slots() > zero_at_data_peak) begin
        zero_at_data_peak = agent_zero_slots();
      end
      agent_queue.push_back(command);
    end

    agent_limit += returned;

    // the slots the mux has charged and not had back
    if (AgentSlots - int'(u_dut.u_comb.slot_free) > slot_charge_peak) begin
      slot_charge_peak = AgentSlots - int'(u_dut.u_comb.slot_free);
    end
    zero_held = agent_zero_slots();
    if (zero_held > zero_slots_peak) zero_slots_peak = zero_held;
    if (zero_held > AgentSlots - int'(u_dut.u_comb.ZeroReserve)) begin
      fail($sformatf("zero fills hold %0d write slots", zero_held));
    end
  endfunction

  function automatic bit agent_full();
    return agent_queue.size() >= AgentQueue;
  endfunction

  // ===========================================================================
  // Step driver
  // ===========================================================================


  function automatic void new_phase();
    if (SCENARIO == ScenarioNarrow || SCENARIO == ScenarioNarrow8 || SCENARIO == ScenarioLarge ||
        SCENARIO == ScenarioContext || SCENARIO == ScenarioContextReset ||
        SCENARIO == ScenarioChroma || SCENARIO == ScenarioChromaShort ||
        SCENARIO == ScenarioZeroPace || SCENARIO == ScenarioChromaMinHeader) begin
      cmd_percent = 100;
      w_percent   = 100;
      gap_percent = 0;
      return;
    end
    case ($urandom_range(
        5
    ))
      0: begin
        cmd_percent = 100;
        w_percent   = 100;
        gap_percent = 0;
      end
      1: begin
        cmd_percent = 30;
        w_percent   = 90;
        gap_percent = 10;
      end
      2: begin
        cmd_percent = 90;
        w_percent   = 30;
        gap_percent = 0;
      end
      3: begin
        cmd_percent = 60;
        w_percent   = 60;
        gap_percent = 50;
      end
      4: begin
        cmd_percent = 0;
        w_percent   = 100;
        gap_percent = 0;
      end
      default: begin
        cmd_percent = 100;
        w_percent   = 100;
        gap_percent = 80;
      end
    endcase
  endfunction

  function automatic void offer_step();
    frame_plan frame = frames[drive_frame];
    geometry geo = frame.geo;
    int slice = frame.step_slice[step_pointer];
    int n = frame.step_block[step_pointer];
    int g = frame.step_index[step_pointer];
    int col = slice % geo.spr;
    int across = geo.blocks_across(col);
    int nb = geo.blocks_of(col);
    block_t block = frame.slices[slice].blocks[n];
    step_if.valid = 1'b1;
    step_if.step = 2'(g);
    step_if.tag = '0;
    step_if.tag.slice = SliceIdxW'(slice);
    step_if.tag.slice_col = SliceColW'(col);
    step_if.tag.slice_row = SliceRowW'(slice / geo.spr);
    step_if.tag.col = BlockColW'(n % across);
    step_if.tag.slice_x0 = BlockColW'(col * geo.slice_w / 8);
    step_if.tag.slice_blocks = BlockColW'(across);
    step_if.tag.row = BlockRowW'(n / across);
    step_if.tag.n = BlockNumW'(n);
    step_if.tag.nb = BlockNumW'(nb);
    step_if.tag.seg_first = n % across == 0;
    step_if.tag.seg_last = n % across == across - 1;
    step_if.tag.slice_last = n == nb - 1;
    step_if.tag.row_last = n == nb - 1 && col == geo.spr - 1;
    step_if.tag.frame_last = n == nb - 1 && col == geo.spr - 1 && slice / geo.spr == geo.sr - 1;
    // the header field carries garbage outside step 0
    step_if.hdr = (g == 0) ? block.hdr : HdrMaxBits'($urandom());
    step_if.hdr_len = (g == 0) ? block.hdr_len : HdrLenW'($urandom());
    for (int c = 0; c < 3; c++) begin
      step_if.data[c] = block.data[g][c];
      step_if.len[c]  = block.len[g][c];
    end
  endfunction

  // The coder keeps valid low in reset, the rest of the step is noise.
  function automatic void scramble_step();
    step_if.valid = 1'b0;
    step_if.tag   = sch_tag_t'({$urandom(), $urandom(), $urandom()});
    step_if.step  = 2'($urandom());
  endfunction

  // A reset restarts every unfinished frame from its first step.
  function automatic void restart_frames();
    commands.delete();
    beats.delete();
    agent_row.delete();
    agent_close.delete();
    agent_slots_reset();
    drive_frame  = 0;
    step_pointer = 0;
    if (frames.size() != 0) begin
      start_checking();
      show_cfg(frames[0].geo);
    end
  endfunction

  function automatic bit frame_ready();
    if (drive_frame >= frames.size()) return 1'b0;
    if (SCENARIO == ScenarioBackToBack) return 1'b1;
    return drive_frame == 0;
  endfunction

  task automatic drive(input bit accepted);
    if (accepted) begin
      step_pointer++;
      steps_taken++;
      if (step_pointer == frames[drive_frame].step_slice.size()) begin
        drive_frame++;
        step_pointer = 0;
      end
    end
    if (reset_left != 0) begin
      reset_left--;
      rst_n = 1'b0;
      scramble_step();
      if (reset_left == 0) begin
        rst_n = 1'b1;
        restart_frames();
        offer_first = 1'b1;
      end
    end else if (offer_first) begin
      // A coder's valid register rises at the first edge out of reset, so
      // the step comes as early as the handshake rules allow.
      offer_first = 1'b0;
      if (frame_ready()) begin
        if (drive_frame == 0 && step_pointer == 0) show_cfg(frames[0].geo);
        offer_step();
        first_offers++;
      end
    end else if (fill_armed && wr_if.cmd_valid && wr_if.cmd_type == WrZero &&
                 $urandom() % 4 == 0) begin
      // One clock of reset while a zero fill is offered. The slice size is
      // noise in that clock, which the block must ignore in reset.
      fill_armed = 1'b0;
      reset_left = 1;
      rst_n = 1'b0;
      resets++;
      scramble_step();
      cfg_if.fmt.slice_beats = BeatOffW'($urandom());
    end else if (reset_armed && $urandom() % reset_odds == 0) begin
      // at most one reset until the next frame completes
      reset_armed = 1'b0;
      reset_left = $urandom_range(3, 1);
      rst_n = 1'b0;
      resets++;
      scramble_step();
    end else if (!step_if.valid || accepted) begin
      if (frame_ready() && !chance(gap_percent)) begin
        if (drive_frame == 0 && step_pointer == 0) show_cfg(frames[0].geo);
        offer_step();
      end else begin
        step_if.valid = 1'b0;
      end
    end
    wr_if.cmd_ready  = chance(cmd_percent) && !agent_holds() && !agent_full();
    wr_if.w_ready    = chance(w_percent);
    wr_if.slot_limit = rst_n ? 6'(agent_limit) : 6'(AgentSlots);
  endtask

  // ===========================================================================
  // Monitor
  // ===========================================================================

  bit reset_seen = 1'b0;

  // Outputs are low from the first edge that sees reset on.
  task automatic sample ();
    bit progress = 1'b0;
    if (!rst_n) begin
      if (reset_seen && (step_if.ready !== 1'b0 || wr_if.cmd_valid !== 1'b0 ||
                         wr_if.w_valid !== 1'b0)) begin
        fail("valid or ready high in reset");
      end
      reset_seen = 1'b1;
      return;
    end
    reset_seen = 1'b0;
    agent_track();
    agent_slots_track();
    if (step_if.valid && step_if.ready) begin
      progress = 1'b1;
      if (int'(step_if.len[1]) == frames[drive_frame].geo.group_limit) heavy_steps++;
      if (frame_start_cycle < 0) frame_start_cycle = int'(cycle);
    end
    if (step_if.valid && !step_if.ready && cmd_percent == 100 && w_percent == 100) begin
      step_stalls++;
    end
    if (wr_if.cmd_valid && wr_if.cmd_ready) begin
      command_t command;
      command.kind  = wr_if.cmd_type;
      command.slice = int'(wr_if.cmd_slice);
      command.row   = int'(wr_if.cmd_row);
      command.beat  = int'(wr_if.cmd_beat);
      command.len   = int'(wr_if.cmd_len);
      commands.push_back(command);
      progress = 1'b1;
    end
    if (wr_if.w_valid && wr_if.w_ready) begin
      beat_t beat;
      beat.data = wr_if.w_data;
      beat.strb = wr_if.w_strb;
      beat.last = wr_if.w_last;
      beats.push_back(beat);
      progress = 1'b1;
    end
    if ($isunknown({wr_if.cmd_valid, wr_if.w_valid, step_if.ready})) begin
      fail("handshake signal unknown");
    end
    apply_writes();
    quiet = progress ? 0 : quiet + 1;
  endtask

  // ===========================================================================
  // Event counts inside the combiner
  // ===========================================================================

  int forced_bursts = 0;
  int full_bursts = 0;
  int flush_bursts = 0;
  int short_bursts = 0;
  int zero_commands = 0;
  int zero_waits = 0;
  int queue_stalls = 0;
  int balance_peak[4] = '{default: 0};
  int lag_peak[4] = '{default: 0};

  int context_misses = 0;
  int context_writes = 0;
  int context_reads = 0;
  int context_resets = 0;
  int segment_resets = 0;
  int fill_resets = 0;

  bit reset_before = 1'b1;

  // each reset counted once, on its first edge
  always @(posedge clk) begin
    if (!rst_n && !reset_before) begin
      if (u_dut.u_context.engine != u_dut.u_context.EngineIdle) context_resets++;
      if (u_dut.u_context.run_open) segment_resets++;
      if (u_dut.u_zero.active && u_dut.u_zero.chunk.entry.kind == sch_mux_pkg::ZeroFill) begin
        fill_resets++;
      end
    end
    reset_before = !rst_n;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.held && !u_dut.context_found) context_misses++;
      if (u_dut.u_context.ram_en && u_dut.u_context.ram_we) context_writes++;
      if (u_dut.u_context.ram_en && !u_dut.u_context.ram_we) context_reads++;
      if (u_dut.u_comb.choose_run && !u_dut.u_comb.bank_full[u_dut.u_comb.current]) forced_bursts++;
      if (u_dut.u_comb.choose_run && u_dut.u_comb.bank_full[u_dut.u_comb.current]) full_bursts++;
      if (u_dut.u_comb.choose_flush) flush_bursts++;
      if (u_dut.u_comb.choose_short) short_bursts++;
      if (u_dut.u_comb.choose_zero) zero_commands++;
      if (u_dut.zero_push_valid && !u_dut.zero_push_ready) zero_waits++;
      if (u_dut.held && !(&u_dut.push_ready && u_dut.seg_push_ready)) queue_stalls++;
      balance_peak[0] = max_int(balance_peak[0], int'(u_dut.g_queue[0].count));
      balance_peak[1] = max_int(balance_peak[1], int'(u_dut.g_queue[1].count));
      balance_peak[2] = max_int(balance_peak[2], int'(u_dut.g_queue[2].count));
      balance_peak[3] = max_int(balance_peak[3], int'(u_dut.g_queue[3].count));
      // lines between a word placed and the highest slot placed before it
      for (int p = 0; p < 4; p++) begin
        automatic logic [sch_mux_pkg::SlotW-1:0] top = u_dut.u_comb.bank_top[u_dut.u_comb.current];
        automatic logic [sch_mux_pkg::SlotW-1:0] slot = u_dut.u_comb.port_slot[p][0];
        automatic int lag = int'(sch_mux_pkg::slot_line(top)) - int'(sch_mux_pkg::slot_line(slot));
        if (u_dut.u_comb.place[p] || u_dut.u_comb.short_grant[p]) begin
          lag_peak[p] = max_int(lag_peak[p], lag);
        end
      end
    end
  end

  // ===========================================================================
  // Context store
  // ===========================================================================

  // The testbench keeps the last context each open slice column stored. A
  // bank marked ready for an open column must hold exactly that context,
  // whether it stayed in the bank or went through the SRAM, and a step must
  // read it back unchanged.
  localparam int Banks = 3;

  sch_mux_pkg::sch_mux_context_t stored_context[int];
  bit column_open[int];
  int stale_banks = 0;
  int stale_reads = 0;
  int context_checks = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      stored_context.delete();
      column_open.delete();
    end else begin
      for (int b = 0; b < Banks; b++) begin
        automatic int column = int'(u_dut.u_context.home[b]);
        if (u_dut.u_context.ready[b] && column_open.exists(column) && column_open[column]) begin
          context_checks++;
          if (u_dut.u_context.bank[b] !== stored_context[column]) begin
            stale_banks++;
            if (stale_banks <= 4) begin
              fail($sformatf("bank %0d is ready for column %0d without its last context", b, column
                   ));
            end
          end
        end
      end
      if (u_dut.fire) begin
        automatic int column = int'(u_dut.held_col);
        if (column_open.exists(
                column
            ) && column_open[column] && u_dut.u_context.current !== stored_context[column]) begin
          stale_reads++;
          if (stale_reads <= 4)
            fail($sformatf("a step of column %0d read a stale context", column));
        end
        stored_context[column] = u_dut.u_context.updated;
        column_open[column] = !u_dut.slice_end;
      end
    end
  end

  // A job runs from its start to the clock that marks its bank ready.
  localparam int JobLimit = 20;

  int job_clocks = 0;
  int longest_job = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_clocks = 0;
    end else if (u_dut.u_context.start || job_clocks != 0) begin
      job_clocks++;
      if (u_dut.u_context.start && u_dut.u_context.quick || u_dut.u_context.finish) begin
        if (job_clocks > longest_job) longest_job = job_clocks;
        if (job_clocks > JobLimit) fail($sformatf("a context job took %0d clocks", job_clocks));
        job_clocks = 0;
      end
    end
  end

  // ===========================================================================
  // Main loop and watchdog
  // ===========================================================================

  initial begin
    bit accepted;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("START sch_mux_tb: scenario %0d, 10-bit %0b, seed %0d", SCENARIO, SCH_HAS_10BIT, seed);

    if (SCENARIO == ScenarioReset) reset_odds = 700;
    else if (SCENARIO == ScenarioContextReset) reset_odds = 400;
    else if (SCENARIO == ScenarioRandom) reset_odds = 20000;
    reset_armed = reset_odds != 0;
    fill_armed = SCENARIO == ScenarioFillReset;

    rst_n = 1'b0;
    step_if.valid = 1'b0;
    scramble_step();
    step_if.valid = 1'b0;
    wr_if.cmd_ready = 1'b0;
    wr_if.w_ready = 1'b0;
    wr_if.slot_limit = 6'(AgentSlots);
    if (SCENARIO == ScenarioZeroPace) agent_latency = SlowLatency;
    reset_left = 3;
    new_phase();
    frames.push_back(make_frame());
    start_checking();
    show_cfg(frames[0].geo);

    while (frames_done < FRAMES) begin
      @(posedge clk);
      cycle++;
      accepted = rst_n && step_if.valid && step_if.ready;
      sample ();
      if (quiet > QuietLimit) begin
        fail($sformatf("no progress for %0d cycles", quiet));
        $fatal(1, "watchdog");
      end
      if (cycle % PhaseCycles == 0) new_phase();
      // Back-to-back frames are planned as soon as the last one is sent.
      if (frames_made < FRAMES) begin
        if (frames.size() == 0) begin
          frames.push_back(make_frame());
          start_checking();
        end else if (SCENARIO == ScenarioBackToBack && drive_frame >= frames.size()) begin
          frames.push_back(make_frame());
        end
      end
      @(negedge clk);
      drive(accepted);
    end

    if (commands.size() != 0 || beats.size() != 0) begin
      fail($sformatf("%0d commands and %0d beats left over", commands.size(), beats.size()));
    end
    if (SCENARIO == ScenarioReset && (resets == 0 || first_offers == 0)) begin
      fail($sformatf("stimulus too weak: %0d resets, %0d offers after reset", resets, first_offers
           ));
    end
    if (SCENARIO == ScenarioOverrun && starved_slices == 0) begin
      fail("no slice of the overrun scenario ran out of slots");
    end
    if ((SCENARIO == ScenarioNarrow || SCENARIO == ScenarioNarrow8) && worst_rate >= 1.0) begin
      fail($sformatf("bus use %.3f beats per clock", worst_rate));
    end
    $display("steps %0d, stalled cycles with the write port ready %0d, resets %0d", steps_taken,
             step_stalls, resets);
    $display(
        "bursts: %0d full, %0d forced, %0d flush, %0d short, %0d zero-queue commands, %0d cycles with the zero queue full",
        full_bursts, forced_bursts, flush_bursts, short_bursts, zero_commands, zero_waits);
    $display("cycles with a step held by a full word queue or segment FIFO: %0d", queue_stalls);
    $display("deepest word queues of %0d and %0d items: H %0d, Y %0d, Co %0d, Cg %0d", HEADER_DEPTH,
             BALANCE_DEPTH, balance_peak[0], balance_peak[1], balance_peak[2], balance_peak[3]);
    $display("most lines a word was placed behind the highest slot: H %0d, Y %0d, Co %0d, Cg %0d",
             lag_peak[0], lag_peak[1], lag_peak[2], lag_peak[3]);
    $display("cycles with a write held by the open-row limit: %0d", agent_waits);
    $display(
        "write slots: %0d charged at most, %0d held by zero fills at most, %0d at most when a data command came, %0d cycles with data waiting for a slot, %0d fills at most holding slots meanwhile",
        slot_charge_peak, zero_slots_peak, zero_at_data_peak, data_slot_waits, zero_ahead_peak);
    if (SCENARIO == ScenarioZeroPace) begin
      if (zero_at_data_peak < AgentSlots / 2) begin
        fail($sformatf("data came while fills held %0d write slots at most", zero_at_data_peak));
      end
      if (zero_slots_peak < AgentSlots - int'(u_dut.u_comb.ZeroReserve)) begin
        fail($sformatf("zero fills held at most %0d write slots, below the bound", zero_slots_peak
             ));
      end
    end
    if (BALANCE_DEPTH <= 4 && queue_stalls == 0) fail("the small queues never filled");
    $display(
        "context store: %0d words written, %0d read, %0d cycles with a step waiting for its context",
        context_writes, context_reads, context_misses);
    $display(
        "resets: %0d inside a segment, %0d during a context write-back or load, %0d in a zero fill",
        segment_resets, context_resets, fill_resets);
    $display("context checks: %0d bank-clocks of open columns, %0d stale banks, %0d stale reads",
             context_checks, stale_banks, stale_reads);
    if (context_writes != 0 && context_checks == 0) fail("no bank of an open column was checked");
    $display("longest context job: %0d clocks", longest_job);
    if (SCENARIO == ScenarioContext) begin
      if (context_misses != 0) fail($sformatf("%0d steps waited for a context", context_misses));
      if (context_writes == 0 || context_reads == 0) fail("the context SRAM was never used");
    end
    if (SCENARIO == ScenarioReset && segment_resets == 0) fail("no reset came inside a segment");
    if (SCENARIO == ScenarioContextReset && context_resets == 0) begin
      fail("no reset came during a context write-back or load");
    end
    if (SCENARIO == ScenarioFillReset && fill_resets < FRAMES / 2) begin
      fail($sformatf("only %0d resets came in a zero fill", fill_resets));
    end

    // Co completes nearly two words a step here, and a step must still be
    // taken every clock while the write port is ready.
    if (SCENARIO == ScenarioChroma || SCENARIO == ScenarioChromaShort ||
        SCENARIO == ScenarioChromaMinHeader) begin
      $display("steps with the largest Co chunk: %0d", heavy_steps);
      if (heavy_steps < steps_taken / 4) fail("too few steps with the largest Co chunk");
      if (step_stalls != 0) fail($sformatf("%0d cycles with a step held", step_stalls));
    end
    if (SCENARIO == ScenarioSkew && forced_bursts == 0) begin
      fail("the skewed scenario forced no window burst");
    end
    if (errors == 0) begin
      $display("PASS sch_mux_tb: scenario %0d, %0d frames, worst bus use %.3f beats per clock",
               SCENARIO, frames_done, worst_rate);
    end else begin
      $display("FAIL sch_mux_tb: %0d errors", errors);
    end
    $finish;
  end

  localparam int unsigned CycleLimit = 4000000;

  initial begin
    @(posedge clk);
    while (cycle < CycleLimit) @(posedge clk);
    $display("FAIL sch_mux_tb: watchdog at cycle %0d", cycle);
    $fatal(1, "watchdog");
  end

endmodule
