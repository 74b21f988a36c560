// =============================================================================
// sch_ent_enc_tb.sv : block coder testbench with a bit-list packer
// =============================================================================

module sch_ent_enc_tb
  import sch_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter int BLOCKS        = 20000
);

  localparam int Comps = 3;
  localparam int Steps = 4;
  localparam int QuotientCap = 8;
  localparam int PhaseCycles = 400;
  localparam int ResetOdds = 5000;
  localparam int ErrorLimit = 10;
  localparam int Lookahead = 4;
  localparam int FullSpeedSteps = 400;
  localparam int ConfigBlocks = 150;
  localparam int StallLimit = 2000;
  localparam int CycleLimit = 20 * Steps * BLOCKS + 20000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  sch_cfg_if cfg ();
  sch_code_if code (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_step_if step (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sch_ent_enc #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .code (code),
      .cfg  (cfg),
      .step (step)
  );

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  int unsigned cycle = 0;
  int unsigned last_progress = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= CycleLimit || cycle - last_progress >= StallLimit) begin
      $display("FAIL sch_ent_enc_tb: watchdog at cycle %0d, last step at %0d", cycle,
               last_progress);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Packer written from the format text
  // ===========================================================================

  typedef bit bit_list_t[$];

  typedef struct {
    sch_tag_t         tag;
    logic [QpW-1:0]   qp;
    logic [CostW-1:0] cost;
    sch_code_t        code;
  } code_item_t;

  typedef struct {
    sch_tag_t  tag;
    int        step;
    bit_list_t hdr;
    bit_list_t group[Comps];
  } step_item_t;

  logic        depth10;
  int unsigned bpp;

  function automatic int sample_bits();
    return depth10 ? 10 : 8;
  endfunction

  // Wc of the component table
  function automatic int comp_bits(input int comp);
    return comp == 0 ? sample_bits() : sample_bits() + 1;
  endfunction

  // b_c of the midpoint table
  function automatic int midpoint_bits(input int comp);
    if (depth10) begin
      return comp == 0 ? 4 : (comp == 1 ? 1 : 2);
    end
    if (bpp == 6) begin
      return comp == 0 ? 2 : 1;
    end
    return comp == 0 ? 3 : (comp == 1 ? 1 : 2);
  endfunction

  // field of n bits, bit 0 first
  function automatic bit_list_t field(input longint value, input int bits);
    bit_list_t list;
    for (int position = 0; position < bits; position++) begin
      list.push_back(value[position]);
    end
    return list;
  endfunction

  function automatic bit_list_t ones(input int count);
    bit_list_t list;
    for (int one = 0; one < count; one++) begin
      list.push_back(1'b1);
    end
    return list;
  endfunction

  function automatic bit_list_t rice(input longint value, input int k);
    longint quotient;
    quotient = value >> k;
    if (quotient < QuotientCap) begin
      return {ones(int'(quotient)), 1'b0, field(value & ((64'd1 << k) - 1), k)};
    end
    return {ones(QuotientCap), field(value, sample_bits() + 4)};
  endfunction

  function automatic bit_list_t header_bits(input sch_code_t value);
    case (value.mode)
      ModeXform: return {1'b0, 1'b0};
      ModeDpcm:  return {1'b0, 1'b1};
      ModeBp:    return {1'b1, 1'b0, field(value.offset, 5)};
      ModeMid:   return {1'b1, 1'b1, 1'b0};
      default: begin
        if (value.two) begin
          return {1'b1, 1'b1, 1'b1, 1'b1, field(value.map, 16)};
        end
        return {1'b1, 1'b1, 1'b1, 1'b0};
      end
    endcase
  endfunction

  function automatic bit_list_t group_bits(input sch_code_t value, input int comp, input int group);
    bit_list_t list;
    case (value.mode)
      ModeMid: begin
        for (int pixel = 4 * group; pixel < 4 * group + 4; pixel++) begin
          list = {list, field(value.comp[comp].val[pixel], midpoint_bits(comp))};
        end
      end
      ModeTwo: begin
        if (group == 0) begin
          list = field(value.comp[comp].val[0], comp_bits(comp));
          if (value.two) begin
            list = {list, field(value.comp[comp].val[1], comp_bits(comp))};
          end
        end
      end
      default: begin
        for (int pixel = 4 * group; pixel < 4 * group + 4; pixel++) begin
          list = {list, rice(value.comp[comp].val[pixel], value.comp[comp].k[group])};
        end
      end
    endcase
    return list;
  endfunction

  // ===========================================================================
  // Stimulus codes
  // ===========================================================================

  int unsigned mode_count[NumModes];
  int unsigned escapes = 0;
  int unsigned plain_codes = 0;
  int unsigned full_groups = 0;

  function automatic bit chance(input int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  function automatic longint rice_value(input int k);
    longint limit;
    limit = 64'd1 << (sample_bits() + 4);
    case ($urandom() % 5)
      0: return 0;
      1: return longint'($urandom()) % (longint'(QuotientCap) << k) % limit;
      2:
      return ((longint'(QuotientCap - 1) << k) + longint'($urandom()) % (64'd1 << (k + 1))) % limit;
      3: return limit - 1 - longint'($urandom() % 16);
      default: return longint'($urandom()) % limit;
    endcase
  endfunction

  function automatic code_item_t new_code(input int number);
    code_item_t item;
    sch_code_t value;
    sch_mode_e mode;
    bit_list_t list;
    logic [$bits(sch_code_t)-1:0] bits;

    for (int word = 0; word < ($bits(sch_code_t) + 31) / 32; word++) begin
      bits = (bits << 32) | $bits(sch_code_t)'($urandom());
    end
    value = bits;
    case ($urandom() % 8)
      0: mode = ModeXform;
      1: mode = ModeDpcm;
      2: mode = ModeBp;
      3, 4: mode = ModeMid;
      5: mode = ModeTwo;
      default: mode = sch_mode_e'($urandom() % 3);
    endcase
    value.mode = mode;

    for (int comp = 0; comp < Comps; comp++) begin
      for (int group = 0; group < 4; group++) begin
        int k;
        k = $urandom() % (sample_bits() + 4);
        if (mode inside {ModeXform, ModeDpcm, ModeBp}) begin
          value.comp[comp].k[group] = KW'(k);
          for (int pixel = 4 * group; pixel < 4 * group + 4; pixel++) begin
            longint m;
            m = chance(8) ? (64'd1 << (sample_bits() + 4)) - 1 - ($urandom() % 4) : rice_value(k);
            value.comp[comp].val[pixel] = ValW'(m);
            if ((m >> k) >= QuotientCap) begin
              escapes++;
            end else begin
              plain_codes++;
            end
          end
        end
      end
      for (int pixel = 0; pixel < BlockPixels; pixel++) begin
        if (mode == ModeMid) begin
          value.comp[comp].val[pixel] = ValW'($urandom() % (1 << midpoint_bits(comp)));
        end else if (mode == ModeTwo && pixel < 2) begin
          value.comp[comp].val[pixel] = ValW'($urandom() % (1 << comp_bits(comp)));
        end
      end
    end

    // lengths the evaluator would claim
    list = header_bits(value);
    value.hdr_len = HdrLenW'(list.size());
    for (int comp = 0; comp < Comps; comp++) begin
      for (int group = 0; group < 4; group++) begin
        list = group_bits(value, comp, group);
        value.comp[comp].len[group] = GroupLenW'(list.size());
        if (list.size() == 4 * (QuotientCap + sample_bits() + 4)) begin
          full_groups++;
        end
      end
    end

    item.tag = sch_tag_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    item.tag.n = BlockNumW'(number);
    item.qp = QpW'($urandom());
    item.cost = CostW'($urandom());
    item.code = value;
    mode_count[mode]++;
    return item;
  endfunction

  function automatic code_item_t random_item();
    code_item_t item;
    logic [$bits(sch_code_t)-1:0] bits;
    for (int word = 0; word < ($bits(sch_code_t) + 31) / 32; word++) begin
      bits = (bits << 32) | $bits(sch_code_t)'($urandom());
    end
    item.tag  = sch_tag_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    item.qp   = QpW'($urandom());
    item.cost = CostW'($urandom());
    item.code = bits;
    return item;
  endfunction

  // ===========================================================================
  // Queues and checks
  // ===========================================================================

  code_item_t  code_queue            [$];
  step_item_t  expected              [$];
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned blocks_taken = 0;
  int unsigned resets = 0;
  int unsigned first_accesses = 0;
  int unsigned stall_cycles = 0;
  int unsigned config_blocks = 0;
  int unsigned configs = 0;
  int unsigned full_speed_first = 0;
  int unsigned full_speed_steps = 0;
  int unsigned full_speed_cycles = 0;
  bit          full_speed = 1'b0;
  logic        was_reset;
  logic        armed = 1'b0;

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_ent_enc_tb: cycle %0d: %s", cycle, message);
    $error("%s", message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "too many errors");
    end
  endtask

  function automatic void expect_block(input code_item_t item);
    step_item_t step_item;
    for (int group = 0; group < Steps; group++) begin
      step_item.tag  = item.tag;
      step_item.step = group;
      step_item.hdr.delete();
      if (group == 0) begin
        step_item.hdr = header_bits(item.code);
      end
      for (int comp = 0; comp < Comps; comp++) begin
        step_item.group[comp] = group_bits(item.code, comp, group);
      end
      expected.push_back(step_item);
    end
  endfunction

  function automatic string compare_bits(input bit_list_t list, input logic [127:0] bits,
                                         input int length, input string name);
    if (length != list.size()) begin
      return $sformatf("%s length %0d, expected %0d", name, length, list.size());
    end
    for (int position = 0; position < list.size(); position++) begin
      if (bits[position] !== list[position]) begin
        return $sformatf("%s bit %0d is %b, expected %b", name, position, bits[position],
                         list[position]);
      end
    end
    return "";
  endfunction

  task automatic check_outputs();
    step_item_t step_item;
    string      problem;

    if (!armed) begin
      armed = 1'b1;
      was_reset = !rst_n;
      return;
    end
    if (was_reset && (step.valid !== 1'b0 || code.ready !== 1'b0)) begin
      fail($sformatf(
           "outputs not clear in reset: step valid %b code ready %b", step.valid, code.ready));
    end
    was_reset = !rst_n;
    if (!rst_n) begin
      return;
    end

    if (code.valid && code.ready) begin
      blocks_taken++;
    end
    if (step.valid === 1'b1 && step.ready) begin
      if (expected.size() == 0) begin
        fail("step without a block");
      end else begin
        step_item = expected.pop_front();
        problem   = "";
        if (step.tag !== step_item.tag || int'(step.step) != step_item.step) begin
          problem = $sformatf("tag or step %0d, expected step %0d", step.step, step_item.step);
        end
        if (problem == "") begin
          problem = compare_bits(step_item.hdr, 128'(step.hdr), int'(step.hdr_len), "header");
        end
        for (int comp = 0; comp < Comps && problem == ""; comp++) begin
          problem = compare_bits(
              step_item.group[comp],
              128'(step.data[comp]),
              int'(step.len[comp]),
              $sformatf(
                  "component %0d", comp)
          );
        end
        if (problem != "") begin
          fail($sformatf(
               "block %0d step %0d mode %0d: %s",
               step_item.tag.n,
               step_item.step,
               code_mode_of(
                   step_item.tag.n
               ),
               problem
               ));
        end
        if (full_speed) begin
          if (full_speed_steps == 0) begin
            full_speed_first = cycle;
          end
          full_speed_steps++;
          full_speed_cycles = cycle - full_speed_first + 1;
        end
        checked++;
        last_progress = cycle;
      end
    end
    if (step.valid === 1'b1 && !step.ready) begin
      stall_cycles++;
    end
  endtask

  // mode of a block still in flight, for messages
  sch_mode_e mode_of_block[int unsigned];

  function automatic int code_mode_of(input logic [BlockNumW-1:0] number);
    return mode_of_block.exists(number) ? int'(mode_of_block[number]) : -1;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned seed;
  int unsigned valid_percent;
  int unsigned ready_percent;
  int unsigned reset_left;
  int unsigned block_number = 0;
  bit          offer_first;
  bit          first_offer;
  logic        code_valid;
  code_item_t  code_item;
  logic        step_ready;

  assign code.valid = code_valid;
  assign code.tag   = code_item.tag;
  assign code.qp    = code_item.qp;
  assign code.cost  = code_item.cost;
  assign code.code  = code_item.code;
  assign step.ready = step_ready;

  task automatic new_config();
    depth10 = SCH_HAS_10BIT && chance(40);
    bpp = depth10 ? 10 : (chance(50) ? 6 : 8);
    cfg.fmt.depth10 = depth10;
    cfg.fmt.bpp = 4'(bpp);
    config_blocks = 0;
    configs++;
  endtask

  // A full stall is never followed by another, to stay inside the watchdog.
  int unsigned last_phase = 0;

  task automatic new_phase();
    int unsigned phase;
    phase = $urandom() % 5;
    if (phase == 3 && last_phase == 3) begin
      phase = 0;
    end
    last_phase = phase;
    case (phase)
      0: begin
        valid_percent = 100;
        ready_percent = 100;
      end
      1: begin
        valid_percent = 100;
        ready_percent = 30;
      end
      2: begin
        valid_percent = 20;
        ready_percent = 100;
      end
      3: begin
        valid_percent = 100;
        ready_percent = 0;
      end
      default: begin
        valid_percent = 70;
        ready_percent = 70;
      end
    endcase
  endtask

  task automatic flush();
    code_queue.delete();
    expected.delete();
    code_valid = 1'b0;
  endtask

  // Runs on the falling edge after the checks of the rising edge.
  task automatic drive(input logic accepted);
    if (reset_left != 0) begin
      reset_left--;
      rst_n = 1'b0;
      flush();
      if (reset_left == 0) begin
        // valid stays low for one more clock, as behind a reset register
        rst_n       = 1'b1;
        offer_first = 1'b1;
      end
      return;
    end
    if (!full_speed && $urandom() % ResetOdds == 0) begin
      reset_left = 1 + $urandom() % 3;
      rst_n      = 1'b0;
      resets++;
      flush();
      return;
    end

    if (accepted) begin
      expect_block(code_queue.pop_front());
    end

    // new depth and rate once the coder has drained
    if (config_blocks >= ConfigBlocks && code_queue.size() == 0 && expected.size() == 0 &&
        !code_valid) begin
      new_config();
    end
    while (config_blocks < ConfigBlocks && code_queue.size() < Lookahead) begin
      code_item_t item;
      item = new_code(block_number);
      mode_of_block[block_number] = item.code.mode;
      block_number++;
      config_blocks++;
      code_queue.push_back(item);
    end

    if (!code_valid || accepted) begin
      if (code_queue.size() != 0 && (offer_first || chance(valid_percent))) begin
        code_valid = 1'b1;
        code_item  = code_queue[0];
      end else begin
        code_valid = 1'b0;
        code_item  = random_item();
      end
    end
    step_ready  = offer_first || chance(ready_percent);
    first_offer = offer_first && code_valid;
    if (first_offer) begin
      first_accesses++;
    end
    offer_first = 1'b0;
  endtask

  task automatic report();
    string missing;
    missing = "";
    if (resets == 0) missing = {missing, " resets"};
    if (first_accesses < 2) missing = {missing, " first-accesses"};
    if (stall_cycles == 0) missing = {missing, " backpressure"};
    if (escapes == 0) missing = {missing, " escapes"};
    if (full_groups == 0) missing = {missing, " full-groups"};
    if (configs < 3) missing = {missing, " configurations"};
    for (int mode = 0; mode < NumModes; mode++) begin
      if (mode_count[mode] == 0) missing = {missing, $sformatf(" mode-%0d", mode)};
    end
    if (missing != "") begin
      fail({"stimulus too weak:", missing});
    end
    if (full_speed_steps < FullSpeedSteps || full_speed_cycles != full_speed_steps) begin
      fail($sformatf(
           "%0d steps in %0d clocks at full speed, expected one a clock",
           full_speed_steps,
           full_speed_cycles
           ));
    end

    $display("INFO sch_ent_enc_tb: modes xform %0d dpcm %0d bp %0d mid %0d two %0d",
             mode_count[ModeXform], mode_count[ModeDpcm], mode_count[ModeBp], mode_count[ModeMid],
             mode_count[ModeTwo]);
    $display("INFO sch_ent_enc_tb: %0d escapes, %0d plain codes, %0d full groups", escapes,
             plain_codes, full_groups);
    if (errors == 0) begin
      $display("PASS sch_ent_enc_tb: %0d blocks, %0d steps, %0d resets, %0d stalled cycles",
               blocks_taken, checked, resets, stall_cycles);
    end else begin
      $display("FAIL sch_ent_enc_tb: %0d errors", errors);
    end
  endtask

  initial begin
    logic accepted;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("START sch_ent_enc_tb: SCH_HAS_10BIT %0d seed %0d", SCH_HAS_10BIT, seed);

    for (int mode = 0; mode < NumModes; mode++) begin
      mode_count[mode] = 0;
    end
    cfg.fmt     = '0;
    cfg.win     = '0;
    cfg.qpt     = '0;
    cfg.lambda  = '0;
    rst_n       = 1'b0;
    code_valid  = 1'b0;
    step_ready  = 1'b0;
    offer_first = 1'b0;
    first_offer = 1'b0;
    new_config();
    code_item     = random_item();
    reset_left    = 3;
    valid_percent = 100;
    ready_percent = 100;
    full_speed    = 1'b1;

    while (checked < Steps * BLOCKS) begin
      @(posedge clk);
      accepted = code_valid && code.ready;
      if (first_offer && !accepted) begin
        fail("first code after reset not taken");
      end
      first_offer = 1'b0;
      check_outputs();
      if (full_speed && full_speed_steps >= FullSpeedSteps) begin
        full_speed = 1'b0;
        new_phase();
      end else if (!full_speed && cycle % PhaseCycles == 0) begin
        new_phase();
      end
      @(negedge clk);
      drive(accepted);
    end

    report();
    $finish;
  end

endmodule
