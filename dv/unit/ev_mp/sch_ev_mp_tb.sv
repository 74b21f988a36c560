// =============================================================================
// sch_ev_mp_tb.sv : midpoint evaluator testbench with format reference
// =============================================================================

module sch_ev_mp_tb
  import sch_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter int BLOCKS        = 6000
);

  localparam int PhaseBlocks = 300;
  localparam int ResetOdds = 2000;
  localparam int ErrorLimit = 10;
  localparam int CycleLimit = 60 * BLOCKS + 5000;
  localparam int ThroughputCycles = 400;
  localparam int BlockClocks = 4;

  logic clk;
  logic rst_n;

  sch_blk_if blk (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if cfg ();
  sch_cand_if mid (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cand_if two (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sch_ev_mp #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .blk  (blk),
      .cfg  (cfg),
      .mid  (mid),
      .two  (two)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  int unsigned cycle;

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= CycleLimit) begin
      $display("FAIL sch_ev_mp_tb: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Reference of the format rules
  // ===========================================================================

  typedef struct {
    sch_tag_t         tag;
    logic [QpW-1:0]   qp;
    logic             offered;
    logic [DistW-1:0] distortion;
    logic [CostW-1:0] cost;
    sch_code_t        code;
    sch_blk_t         recon;
  } cand_t;

  // bits kept per component
  function automatic int kept_bits(int depth, int bpp, int comp);
    if (depth == 10) return (comp == 0) ? 4 : (comp == 1 ? 1 : 2);
    if (bpp == 6) return (comp == 0) ? 2 : 1;
    return (comp == 0) ? 3 : (comp == 1 ? 1 : 2);
  endfunction

  function automatic int sample_width(int depth, int comp);
    return (comp == 0) ? depth : depth + 1;
  endfunction

  function automatic int sample_of(sch_ycc_t px, int comp);
    case (comp)
      0: return int'(px.y);
      1: return int'(px.co);
      default: return int'(px.cg);
    endcase
  endfunction

  function automatic int unsigned_of(sch_ycc_t px, int comp, int depth);
    return (comp == 0) ? sample_of(px, 0) : sample_of(px, comp) + (1 << depth);
  endfunction

  // samples are in range, so only the low bits of each integer are kept
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sch_ycc_t make_ycc(int y, int co, int cg);
    sch_ycc_t px;
    px.y  = y[YW-1:0];
    px.co = co[CW-1:0];
    px.cg = cg[CW-1:0];
    return px;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic cand_t expect_mid(sch_blk_t pix, sch_tag_t tag, logic [QpW-1:0] qp, int depth,
                                       int bpp);
    cand_t  c;
    int     kept               [3];
    int     shift              [3];
    int     recon_u            [3];
    int     recon_s            [3];
    int     error;
    longint distortion;
    int     header_and_samples;
    c.tag              = tag;
    c.qp               = qp;
    c.offered          = 1'b1;
    c.code             = '0;
    c.code.mode        = ModeMid;
    c.code.hdr_len     = HdrLenW'(3);
    header_and_samples = 3;
    for (int comp = 0; comp < 3; comp++) begin
      kept[comp]  = kept_bits(depth, bpp, comp);
      shift[comp] = sample_width(depth, comp) - kept[comp];
      header_and_samples += BlockPixels * kept[comp];
      for (int g = 0; g < 4; g++) begin
        c.code.comp[comp].len[g] = GroupLenW'(4 * kept[comp]);
      end
    end
    distortion = 0;
    for (int i = 0; i < BlockPixels; i++) begin
      for (int comp = 0; comp < 3; comp++) begin
        int u;
        u = unsigned_of(pix[i], comp, depth);
        c.code.comp[comp].val[i] = ValW'(u >> shift[comp]);
        recon_u[comp] = ((u >> shift[comp]) << shift[comp]) + (1 << (shift[comp] - 1));
        recon_s[comp] = (comp == 0) ? recon_u[comp] : recon_u[comp] - (1 << depth);
        error = sample_of(pix[i], comp) - recon_s[comp];
        distortion += longint'((comp == 0) ? 12 : (comp == 1 ? 2 : 3)) * error * error;
      end
      c.recon[i] = make_ycc(recon_s[0], recon_s[1], recon_s[2]);
    end
    c.distortion = DistW'(distortion);
    c.cost       = CostW'(header_and_samples);
    return c;
  endfunction

  function automatic logic qualifies(sch_blk_t pix);
    sch_ycc_t second;
    logic     found;
    found  = 1'b0;
    second = pix[0];
    for (int i = 1; i < BlockPixels; i++) begin
      if (pix[i] != pix[0]) begin
        if (!found) begin
          found  = 1'b1;
          second = pix[i];
        end else if (pix[i] != second) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic cand_t expect_two(sch_blk_t pix, sch_tag_t tag, logic [QpW-1:0] qp,
                                       logic offered, int depth);
    cand_t    c;
    sch_ycc_t second;
    logic     two_colors;
    c.tag        = tag;
    c.qp         = qp;
    c.offered    = offered;
    c.distortion = '0;
    c.recon      = pix;
    c.code       = '0;
    two_colors   = 1'b0;
    second       = pix[0];
    for (int i = 1; i < BlockPixels; i++) begin
      if (!two_colors && pix[i] != pix[0]) begin
        two_colors = 1'b1;
        second     = pix[i];
      end
    end
    c.code.mode = ModeTwo;
    c.code.two  = two_colors;
    for (int i = 0; i < BlockPixels; i++) begin
      c.code.map[i] = two_colors && pix[i] == second;
    end
    // flat 3 + 1 + 3N + 2, two-color 3 + 1 + 16 + 2 (3N + 2)
    c.code.hdr_len = HdrLenW'(two_colors ? 3 + 1 + 16 : 3 + 1);
    c.cost = CostW'(two_colors ? 3 + 1 + 16 + 2 * (3 * depth + 2) : 3 + 1 + 3 * depth + 2);
    for (int comp = 0; comp < 3; comp++) begin
      c.code.comp[comp].val[0] = ValW'(unsigned_of(pix[0], comp, depth));
      if (two_colors) begin
        c.code.comp[comp].val[1] = ValW'(unsigned_of(second, comp, depth));
      end
      c.code.comp[comp].len[0] = GroupLenW'((two_colors ? 2 : 1) * sample_width(depth, comp));
    end
    return c;
  endfunction

  // ===========================================================================
  // Stimulus values
  // ===========================================================================

  int depth;
  int bpp;

  function automatic int draw(int low, int high);
    return low + int'($urandom() % (high - low + 1));
  endfunction

  function automatic sch_ycc_t rgb_pixel(int r, int g, int b);
    int co;
    int t;
    int cg;
    co = r - b;
    t  = b + (co >>> 1);
    cg = g - t;
    return make_ycc(t + (cg >>> 1), co, cg);
  endfunction

  function automatic sch_ycc_t random_rgb();
    int top;
    top = (1 << depth) - 1;
    return rgb_pixel(draw(0, top), draw(0, top), draw(0, top));
  endfunction

  function automatic sch_ycc_t random_range();
    int top;
    top = (1 << depth) - 1;
    return make_ycc(draw(0, top), draw(-top, top), draw(-top, top));
  endfunction

  function automatic sch_ycc_t extreme();
    int top;
    int values[5];
    top = (1 << depth) - 1;
    values = '{-top, -1, 0, 1, top};
    return make_ycc(($urandom() % 2 == 1) ? top : 0, values[$urandom()%5], values[$urandom()%5]);
  endfunction

  int unsigned kind_count[6];

  function automatic sch_blk_t random_block(output logic [2:0] kind);
    sch_blk_t pix;
    sch_ycc_t palette[3];
    kind = 3'($urandom() % 6);
    for (int p = 0; p < 3; p++) begin
      palette[p] = ($urandom() % 2 == 1) ? random_rgb() : extreme();
    end
    for (int i = 0; i < BlockPixels; i++) begin
      case (kind)
        0: pix[i] = random_rgb();
        1: pix[i] = palette[0];
        2: pix[i] = palette[$urandom()%2];
        3: pix[i] = palette[$urandom()%3];
        4: pix[i] = extreme();
        default: pix[i] = random_range();
      endcase
    end
    return pix;
  endfunction

  function automatic sch_tag_t random_tag();
    logic [$bits(sch_tag_t)-1:0] bits;
    for (int w = 0; w < $bits(sch_tag_t); w += 32) begin
      bits[w+:32] = $urandom();
    end
    return bits;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  cand_t       expected_mid       [$];
  cand_t       expected_two       [$];
  int unsigned errors = 0;
  int unsigned accepted = 0;
  int unsigned mid_taken = 0;
  int unsigned two_taken = 0;
  int unsigned mid_stalls = 0;
  int unsigned two_stalls = 0;
  int unsigned split_takes = 0;
  int unsigned offered_blocks = 0;
  int unsigned resets = 0;
  int unsigned first_offers = 0;
  logic        first_cycle;

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_ev_mp_tb: cycle %0d: %s", cycle, message);
    $error("%s", message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "too many errors");
    end
  endtask

  // The scores are compared when they are taken, and the codes and
  // reconstructions when the testbench, standing in for the decision,
  // retires the block from the evaluator's hold, both candidates at once.
  cand_t held_mid[$];
  cand_t held_two[$];
  bit    payload_only;

  task automatic compare(input string name, input cand_t exp, input logic [QpW-1:0] qp,
                         input sch_tag_t tag, input logic offered,
                         input logic [DistW-1:0] distortion, input logic [CostW-1:0] cost,
                         input sch_code_t code, input sch_blk_t recon);
    if (!payload_only && (tag !== exp.tag || qp !== exp.qp || offered !== exp.offered)) begin
      fail($sformatf(
           "%s: tag, qp or offered differ (offered %b, expected %b)", name, offered, exp.offered));
      return;
    end
    if (!exp.offered) begin
      return;
    end
    if (!payload_only) begin
      if (distortion !== exp.distortion) begin
        fail($sformatf("%s: distortion %0d, expected %0d", name, distortion, exp.distortion));
      end
      if (cost !== exp.cost) begin
        fail($sformatf("%s: cost %0d, expected %0d", name, cost, exp.cost));
      end
      return;
    end
    if (code !== exp.code) begin
      fail($sformatf("%s: code %h, expected %h", name, code, exp.code));
    end
    if (recon !== exp.recon) begin
      fail($sformatf("%s: recon %h, expected %h", name, recon, exp.recon));
    end
  endtask

  // Runs just after a rising edge on the values the edge sampled.
  task automatic sample ();
    logic mid_take;
    logic two_take;

    if (!rst_n) begin
      expected_mid.delete();
      expected_two.delete();
      held_mid.delete();
      held_two.delete();
      return;
    end

    if (mid.retire !== two.retire) begin
      fail("midpoint and two-color retires differ");
    end
    if (mid.retire) begin
      if (held_mid.size() == 0 || held_two.size() == 0) begin
        fail("retire without a block held");
      end else begin
        payload_only = 1'b1;
        compare("midpoint", held_mid.pop_front(), mid.qp, mid.tag, mid.offered, mid.distortion,
                mid.cost, mid.code, mid.recon);
        compare("two-color", held_two.pop_front(), two.qp, two.tag, two.offered, two.distortion,
                two.cost, two.code, two.recon);
      end
    end

    if (first_cycle && blk.valid) begin
      first_offers++;
      if (blk.ready !== 1'b1) begin
        fail("block not taken in the first cycle after reset");
      end
    end

    if (blk.valid && blk.ready) begin
      expected_mid.push_back(expect_mid(blk.pix, blk.tag, blk.qp, depth, bpp));
      expected_two.push_back(expect_two(blk.pix, blk.tag, blk.qp, blk.two, depth));
      accepted++;
    end

    mid_take = mid.valid && mid.ready;
    two_take = two.valid && two.ready;
    if (mid.valid && !mid.ready) mid_stalls++;
    if (two.valid && !two.ready) two_stalls++;
    if (mid_take != two_take) split_takes++;

    if (mid_take) begin
      if (expected_mid.size() == 0) begin
        fail("midpoint candidate without a block");
      end else begin
        payload_only = 1'b0;
        compare("midpoint", expected_mid[0], mid.qp, mid.tag, mid.offered, mid.distortion,
                mid.cost, mid.code, mid.recon);
        held_mid.push_back(expected_mid.pop_front());
      end
      mid_taken++;
    end
    if (two_take) begin
      if (expected_two.size() == 0) begin
        fail("two-color candidate without a block");
      end else begin
        payload_only = 1'b0;
        compare("two-color", expected_two[0], two.qp, two.tag, two.offered, two.distortion,
                two.cost, two.code, two.recon);
        held_two.push_back(expected_two.pop_front());
      end
      if (two.offered) offered_blocks++;
      two_taken++;
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned valid_percent;
  int unsigned mid_percent;
  int unsigned two_percent;
  int unsigned reset_left;
  logic        resets_enabled;

  function automatic bit chance(input int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  task automatic new_phase();
    int unsigned pick;
    pick = $urandom() % 6;
    valid_percent = (pick == 0) ? 30 : ((pick == 1) ? 70 : 100);
    case ($urandom() % 5)
      0: begin
        mid_percent = 100;
        two_percent = 100;
      end
      1: begin
        mid_percent = 50;
        two_percent = 50;
      end
      2: begin
        mid_percent = 100;
        two_percent = 20;
      end
      3: begin
        mid_percent = 20;
        two_percent = 100;
      end
      default: begin
        mid_percent = 10;
        two_percent = 10;
      end
    endcase
  endtask

  task automatic new_block();
    logic [2:0] kind;
    blk.pix = random_block(kind);
    blk.two = qualifies(blk.pix);
    blk.tag = random_tag();
    blk.qp  = QpW'($urandom());
    kind_count[kind]++;
  endtask

  // Runs on the falling edge. A block is held while valid waits for ready.
  task automatic drive(input logic taken, input logic sending);
    first_cycle = 1'b0;
    if (reset_left != 0) begin
      reset_left--;
      rst_n     = 1'b0;
      blk.valid = chance(50);
      if (reset_left == 0) begin
        // offer a block in the first cycle out of reset
        rst_n       = 1'b1;
        blk.valid   = 1'b1;
        first_cycle = 1'b1;
        new_block();
      end
    end else if (resets_enabled && $urandom() % ResetOdds == 0) begin
      reset_left = 1 + $urandom() % 3;
      rst_n      = 1'b0;
      resets++;
    end else if (!blk.valid || taken) begin
      blk.valid = sending && chance(valid_percent);
      if (blk.valid) begin
        new_block();
      end
    end
    mid.ready  = chance(mid_percent);
    two.ready  = chance(two_percent);
    mid.retire = held_mid.size() != 0 && held_two.size() != 0 &&
        chance(mid_percent > two_percent ? two_percent : mid_percent);
    two.retire = mid.retire;
  endtask

  task automatic set_rate(input int new_depth, input int new_bpp);
    depth           = new_depth;
    bpp             = new_bpp;
    cfg.fmt         = '0;
    cfg.fmt.depth10 = new_depth == 10;
    cfg.fmt.bpp     = 4'(new_bpp);
    cfg.fmt.frame_w = 12'd1920;
    cfg.fmt.slice_w = 12'd480;
    cfg.win         = '0;
    cfg.qpt         = '0;
    cfg.lambda      = '0;
  endtask

  // one clock of traffic
  task automatic step(input logic sending);
    logic taken;
    @(posedge clk);
    taken = blk.valid && blk.ready;
    sample ();
    @(negedge clk);
    drive(taken, sending);
  endtask

  // stops the input and waits until every block has left
  task automatic drain();
    int unsigned guard;
    guard = 0;
    while ((blk.valid || expected_mid.size() != 0 || expected_two.size() != 0 ||
            held_mid.size() != 0) && guard < 2000) begin
      step(1'b0);
      guard++;
    end
    if (expected_mid.size() != 0 || expected_two.size() != 0) begin
      fail($sformatf(
           "%0d midpoint and %0d two-color candidates missing",
           expected_mid.size(),
           expected_two.size()
           ));
      expected_mid.delete();
      expected_two.delete();
    end
  endtask

  // Input always valid and outputs always ready: every block must follow the
  // one before within four clocks.
  task automatic throughput();
    int unsigned taken_before;
    int unsigned last_count;
    int unsigned last_cycle;
    int unsigned largest_gap;
    bit          seen;
    mid_percent    = 100;
    two_percent    = 100;
    valid_percent  = 100;
    resets_enabled = 1'b0;
    taken_before   = accepted;
    last_count     = accepted;
    last_cycle     = 0;
    largest_gap    = 0;
    seen           = 1'b0;
    for (int c = 0; c < ThroughputCycles; c++) begin
      step(1'b1);
      if (accepted != last_count) begin
        if (seen && cycle - last_cycle > largest_gap) largest_gap = cycle - last_cycle;
        seen       = 1'b1;
        last_cycle = cycle;
        last_count = accepted;
      end
    end
    if (largest_gap > BlockClocks || accepted - taken_before < ThroughputCycles / BlockClocks - 1)
        begin
      fail($sformatf(
           "%0d blocks in %0d clocks, largest gap %0d clocks",
           accepted - taken_before,
           ThroughputCycles,
           largest_gap
           ));
    end else begin
      $display("throughput: %0d blocks in %0d clocks, largest gap %0d clocks",
               accepted - taken_before, ThroughputCycles, largest_gap);
    end
    drain();
    resets_enabled = 1'b1;
  endtask

  int unsigned seed;
  int          rates        [3][2];
  int          rate_count;
  int unsigned random_start;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("START sch_ev_mp_tb: SCH_HAS_10BIT %0d BLOCKS %0d seed %0d", SCH_HAS_10BIT, BLOCKS,
             seed);

    rates          = '{'{8, 6}, '{8, 8}, '{10, 10}};
    rate_count     = SCH_HAS_10BIT ? 3 : 2;

    rst_n          = 1'b0;
    blk.valid      = 1'b0;
    blk.pix        = '0;
    blk.tag        = '0;
    blk.two        = 1'b0;
    blk.qp         = '0;
    mid.ready      = 1'b0;
    two.ready      = 1'b0;
    mid.retire     = 1'b0;
    two.retire     = 1'b0;
    reset_left     = 3;
    resets_enabled = 1'b1;
    set_rate(8, 8);
    new_phase();

    for (int r = 0; r < rate_count; r++) begin
      set_rate(rates[r][0], rates[r][1]);
      throughput();
    end

    random_start = accepted;
    while (accepted < random_start + BLOCKS) begin
      logic [1:0] r;
      r = 2'($urandom() % rate_count);
      set_rate(rates[r][0], rates[r][1]);
      new_phase();
      for (int b = accepted; accepted < b + PhaseBlocks && accepted < random_start + BLOCKS;) begin
        step(1'b1);
      end
      drain();
    end

    for (int k = 0; k < 6; k++) begin
      if (kind_count[k] == 0) begin
        fail($sformatf("no block of kind %0d", k));
      end
    end
    if (mid_stalls == 0 || two_stalls == 0 || split_takes == 0 || resets == 0 ||
        first_offers == 0 || offered_blocks == 0) begin
      fail($sformatf(
           "stimulus too weak: %0d/%0d stalls, %0d split, %0d resets, %0d first, %0d offered",
           mid_stalls,
           two_stalls,
           split_takes,
           resets,
           first_offers,
           offered_blocks
           ));
    end
    if (errors == 0) begin
      $display("PASS sch_ev_mp_tb: %0d blocks, %0d offered two-color, %0d resets, %0d split takes",
               accepted, offered_blocks, resets, split_takes);
    end else begin
      $display("FAIL sch_ev_mp_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
