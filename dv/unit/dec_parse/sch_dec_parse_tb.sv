// =============================================================================
// sch_dec_parse_tb.sv : decoder path testbench with reference coder
// =============================================================================

module sch_dec_parse_tb #(
    parameter int FRAME_W       = 128,
    parameter int FRAME_H       = 16,
    parameter int SLICE_W       = 64,
    parameter int SLICE_H       = 8,
    parameter bit DEPTH10       = 1'b0,
    parameter int BPP           = 8,
    parameter int QP_INIT       = 4,
    parameter bit CORRUPT       = 1'b0,
    parameter bit MID_RESET     = 1'b0,
    parameter bit THROUGHPUT    = 1'b0,
    parameter bit TWO_ROWS      = 1'b0,
    parameter bit SPARSE        = 1'b0,
    parameter bit ALL_DPCM      = 1'b0,
    parameter bit RATE_COVER    = 1'b0,
    parameter bit MODEL         = 1'b0,
    parameter int FRAMES        = 2,
    parameter int REQUIRE_WIDE  = 0,
    parameter int LATENCY       = 40,
    // The sine wave of the model with the reset QP table, and with THROUGHPUT
    // no output stall past line 0
    parameter bit WAVE          = 1'b0,
    parameter bit STALL_FREE    = 1'b0,
    // Segment starts made as costly as the budget and cost cap allow (HEAVY),
    // the model's image with noise at segment starts (EDGES), no block stream
    // stall past the first block row (STEADY), and read data withheld in
    // DATA_GAP percent of clocks under THROUGHPUT
    parameter bit HEAVY         = 1'b0,
    parameter bit EDGES         = 1'b0,
    parameter bit STEADY        = 1'b0,
    parameter int DATA_GAP      = 0,
    // Frequencies of the sine wave in thousandths per pixel, and its shift
    parameter int WAVE_X        = 200,
    parameter int WAVE_Y        = 280,
    parameter int WAVE_SHIFT    = 84,
    // Fewest slots that steps 0 to 2 of some segment start must draw
    parameter int REQUIRE_DRAW  = 0,
    // The memory takes the last RdRowEnd of a frame only after the frame done
    parameter bit ROW_END_HOLD  = 1'b0,
    // Read data in runs of about PACE_ON clocks with valid and PACE_OFF
    // clocks without, behind the agent's command queue and read limit, and
    // one frame start past FRAMES
    parameter int PACE_ON       = 0,
    parameter int PACE_OFF      = 0,
    // Fewest frames whose last block leaves with the agent's queue full
    parameter int REQUIRE_FULL  = 0,
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter bit SCH_HAS_BP    = 1'b1
);

  import sch_pkg::*;

  localparam int ModeXform = 0;
  localparam int ModeDpcm = 1;
  localparam int ModeBp = 2;
  localparam int ModeMid = 3;
  localparam int ModeTwo = 4;
  localparam int ErrorLimit = 10;

  // ===========================================================================
  // Geometry and format, from the format text
  // ===========================================================================

  localparam int N = DEPTH10 ? 10 : 8;
  localparam int Spr = (FRAME_W + SLICE_W - 1) / SLICE_W;
  localparam int LastW = FRAME_W - (Spr - 1) * SLICE_W;
  localparam int Sr = FRAME_H / SLICE_H;
  localparam int Segments = SLICE_H / 2;
  localparam int Budget = SLICE_W * SLICE_H * BPP;
  localparam int SliceBeats = (Budget + 127) / 128;
  localparam int SliceBytes = 16 * SliceBeats;
  localparam int Slots = Budget / 48;
  localparam int QpMax = 2 * N - 1;
  localparam int GroupMax = 4 * (8 + N + 4);
  localparam int Wm = N + 4;
  localparam int MidY = N == 10 ? 4 : (BPP == 6 ? 2 : 3);
  localparam int MidCo = 1;
  localparam int MidCg = (BPP == 6) ? 1 : 2;
  localparam int MidCost = 3 + 16 * (MidY + MidCo + MidCg);
  localparam int TwoCost = 3 + 1 + 16 + 2 * (3 * N + 2);
  localparam int ReserveF = MidCost > TwoCost ? MidCost : TwoCost;
  localparam int Tail = (20 + 47) + 3 * (GroupMax + 47) + 47;
  localparam int FrameBlocks = (FRAME_W / 8) * (FRAME_H / 2);
  localparam int FrameBeats = FRAME_W * FRAME_H / 4;
  localparam bit Paced = PACE_ON > 0;
  localparam int PacedBeats = Spr * Sr * SliceBeats;
  localparam int FrameLimit = Paced ? 4 * PacedBeats * (PACE_ON + PACE_OFF) / PACE_ON
      + 4 * FrameBeats + 20 * LATENCY + 20000 : 0;
  localparam int CycleLimit = Paced ? FrameLimit * (FRAMES + 2)
      : 200 * FrameBlocks * (FRAMES + 1) + 20000;

  // Commands the agent holds (two-entry command FIFO and two address stages)
  // and its limit of open read bursts
  localparam int AgentQueue = 4;
  localparam int AgentOpen = 8;

  function automatic int comp_bits(int comp);
    return comp == 0 ? N : N + 1;
  endfunction

  function automatic int mid_keep(int comp);
    return comp == 0 ? MidY : (comp == 1 ? MidCo : MidCg);
  endfunction

  function automatic int slice_width(int col);
    return col == Spr - 1 ? LastW : SLICE_W;
  endfunction

  function automatic int k_default(int comp, int qp);
    int shift;
    shift = comp == 0 ? qp / 2 : (qp + 1) / 2;
    return shift >= 2 ? 0 : 2 - shift;
  endfunction

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  sch_rd_if rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if cfg ();
  sch_ctl_if ctl ();
  sch_dblk_if dblk (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_pix_if dpix (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_rec_if rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_axis_if axis (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sch_dec_parse #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT),
      .SCH_HAS_BP   (SCH_HAS_BP)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .rd   (rd.src),
      .cfg  (cfg.dst),
      .ctl  (ctl.dparse),
      .blk  (dblk.src)
  );

  sch_dec_recon #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT),
      .SCH_HAS_BP   (SCH_HAS_BP)
  ) u_recon (
      .clk  (clk),
      .rst_n(rst_n),
      .blk  (dblk.dst),
      .cfg  (cfg.dst),
      .ctl  (ctl.drecon),
      .pix  (dpix.src),
      .rec  (rec.src)
  );

  sch_dec_out #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT)
  ) u_out (
      .clk   (clk),
      .rst_n (rst_n),
      .pix   (dpix.dst),
      .cfg   (cfg.dst),
      .ctl   (ctl.dout),
      .m_axis(axis.src)
  );

  // decoder set as the register block derives it
  initial begin
    cfg.fmt             = '0;
    cfg.fmt.frame_w     = DimW'(FRAME_W);
    cfg.fmt.frame_h     = DimW'(FRAME_H);
    cfg.fmt.slice_w     = DimW'(SLICE_W);
    cfg.fmt.slice_h     = DimW'(SLICE_H);
    cfg.fmt.depth10     = DEPTH10;
    cfg.fmt.bpp         = 4'(BPP);
    cfg.fmt.qp_init     = QpW'(QP_INIT);
    cfg.fmt.spr         = SliceColW'(Spr);
    cfg.fmt.last_w      = DimW'(LastW);
    cfg.fmt.budget      = BudgetW'(Budget);
    cfg.fmt.slice_beats = BeatOffW'(SliceBeats);
    cfg.fmt.reserve_f   = 8'(ReserveF);
    cfg.fmt.reserve_t   = 10'(Tail);
    cfg.win             = '0;
    cfg.qpt             = '0;
    cfg.lambda          = '0;
  end


  // ===========================================================================
  // Watchdog and errors
  // ===========================================================================

  int unsigned cycle = 0;
  int unsigned errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= CycleLimit) begin
      $display(
          "FAIL sch_dec_parse_tb: watchdog at cycle %0d: %0d started, %0d blocks, %0d beats, %0d reads",
          cycle, frames_started, blocks_seen, beats_seen, commands);
      $fatal(1, "watchdog");
    end
    if (Paced && rst_n === 1'b1) begin
      if (decoder_busy && cycle - frame_start_cycle > FrameLimit) begin
        $display(
            "FAIL sch_dec_parse_tb: watchdog: frame %0d did not complete in %0d cycles: %0d blocks, %0d beats, row %0d open, %0d bursts open",
            frames_started, FrameLimit, blocks_seen, beats_seen, open_row, agent_open);
        $fatal(1, "watchdog");
      end
      if (!decoder_busy && frames_started <= FRAMES && cycle - frame_end_cycle > FrameLimit) begin
        $display(
            "FAIL sch_dec_parse_tb: watchdog: frame %0d did not start in %0d cycles after frame %0d: row %0d open, %0d bursts open, %0d commands queued, read command %b",
            frames_started + 1, FrameLimit, frames_started, open_row, agent_open,
            agent_commands.size(), rd.cmd_valid);
        $fatal(1, "watchdog");
      end
    end
  end

  // A test listed as a known issue prints its listed failures as KNOWN
  task automatic fail(input string message);
    if (sch_dp_known_issue(message) != 0) begin
      $display("KNOWN cycle %0d: %s", cycle, message);
      return;
    end
    errors++;
    $display("FAIL sch_dec_parse_tb: cycle %0d: %s", cycle, message);
    $error("%s", message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "too many errors");
    end
  endtask

  // ===========================================================================
  // Reference block codes
  // ===========================================================================

  typedef struct {
    int mode;
    bit two;
    int map;
    int offset;
    int hdr_len;
    int val[3][16];
    int k[3][4];
    int len[3][4];
    int cost;
    int qp;
  } code_t;

  byte unsigned mem        [];
  code_t        encoded    []             [$];

  // ---------------------------------------------------------------------------
  // Rate control and k context
  // ---------------------------------------------------------------------------

  int           qpt_th     [16          ];
  int           qpt_qp     [16          ];
  int           rc_fullness[$           ];
  int           rc_k       [MaxBlockCols] [3] [4];

  // Thresholds spread over the fullness a slice reaches, values up to 31 so
  // that some lie above QP_MAX
  function automatic void random_table();
    int low;
    int high;
    low = Tail - 48 * BPP - $urandom_range(200);
    high = Tail + 48 * BPP + $urandom_range(200);
    qpt_th[0] = -32768;
    for (int i = 1; i < 16; i++) qpt_th[i] = $urandom_range(high - low) + low;
    qpt_th.sort();
    for (int i = 0; i < 16; i++) begin
      qpt_qp[i] = i % 3 == 1 ? $urandom_range(31, QpMax + 1) : $urandom_range(QpMax);
    end
    for (int i = 0; i < 16; i++) begin
      cfg.qpt[i].th = ThW'(qpt_th[i]);
      cfg.qpt[i].qp = QpW'(qpt_qp[i]);
    end
  endfunction

  // The table after reset
  function automatic void reset_table();
    for (int i = 0; i < 16; i++) begin
      qpt_th[i] = 1200 * i - 12000;
      qpt_qp[i] = i < 3 ? 0 : i - 3;
      cfg.qpt[i].th = ThW'(qpt_th[i]);
      cfg.qpt[i].qp = QpW'(qpt_qp[i]);
    end
  endfunction

  function automatic int qp_of_fullness(int fullness);
    int index;
    index = 0;
    for (int i = 1; i < 16; i++) if (fullness >= qpt_th[i]) index++;
    if (qpt_qp[index] > QpMax) qp_clamped++;
    return qpt_qp[index] > QpMax ? QpMax : qpt_qp[index];
  endfunction

  function automatic int bit_length(int value);
    int length;
    length = 0;
    while (value > 0) begin
      length++;
      value >>= 1;
    end
    return length;
  endfunction

  // QP of block n and the k of each of its groups
  function automatic code_t block_start(code_t code, int n, int row_blocks);
    code.qp = n < 8 ? QP_INIT : qp_of_fullness(rc_fullness[n-8]);
    for (int comp = 0; comp < 3; comp++) begin
      for (int g = 0; g < 4; g++) begin
        code.k[comp][g] = n < row_blocks ? k_default(comp, code.qp) : rc_k[n%row_blocks][comp][g];
      end
    end
    return code;
  endfunction

  function automatic void block_finish(code_t code, int n, int row_blocks);
    int previous;
    int fullness;
    for (int comp = 0; comp < 3; comp++) begin
      for (int g = 0; g < 4; g++) begin
        int k;
        k = code.k[comp][g];
        if (code.mode == ModeXform || code.mode == ModeDpcm || code.mode == ModeBp) begin
          int sum;
          sum = 0;
          for (int v = 0; v < 4; v++) sum += code.val[comp][4*g+v];
          k = bit_length(sum >> 2);
          if (k > N + 3) k = N + 3;
        end
        rc_k[n%row_blocks][comp][g] = k;
      end
    end
    previous = rc_fullness.size() == 0 ? Tail : rc_fullness[$];
    fullness = previous + code.cost - 16 * BPP;
    if (fullness < -32768) fullness = -32768;
    if (fullness > 32767) fullness = 32767;
    rc_fullness.push_back(fullness);
  endfunction

  // ---------------------------------------------------------------------------
  // Encoder
  // ---------------------------------------------------------------------------

  typedef bit bits_t[$];

  bits_t stream[4];

  function automatic void put(int sub, int value, int width);
    for (int b = 0; b < width; b++) begin
      stream[sub].push_back(1'((value >> b) & 1));
    end
  endfunction

  function automatic void rice_put(int sub, int m, int k);
    if ((m >> k) < 8) begin
      for (int b = 0; b < (m >> k); b++) stream[sub].push_back(1'b1);
      stream[sub].push_back(1'b0);
      put(sub, m & ((1 << k) - 1), k);
    end else begin
      for (int b = 0; b < 8; b++) stream[sub].push_back(1'b1);
      put(sub, m, Wm);
    end
  endfunction

  function automatic int random_color(int comp);
    if (comp == 0) return $urandom_range((1 << N) - 1);
    return $urandom_range((1 << (N + 1)) - 1, 1);
  endfunction

  // Level magnitudes follow the group's k so that the context keeps moving
  function automatic int random_level(int k);
    int width;
    if ($urandom_range(99) < 6) return $urandom_range((1 << Wm) - 1);
    width = k + $urandom_range(3) - 1;
    if (width < 0) width = 0;
    if (width > Wm) width = Wm;
    return $urandom_range((1 << width) - 1);
  endfunction

  function automatic code_t random_code(code_t start);
    code_t code;
    int    pick;
    code    = '{default: 0};
    code.qp = start.qp;
    code.k  = start.k;
    pick    = $urandom_range(99);
    if (SPARSE) pick = pick < 90 ? 45 : pick;
    if (ALL_DPCM) pick = 99;
    if (pick < 30) code.mode = ModeMid;
    else if (pick < 60) code.mode = ModeTwo;
    else code.mode = ALL_DPCM ? ModeDpcm : $urandom_range(2);
    case (code.mode)
      ModeMid: begin
        for (int comp = 0; comp < 3; comp++)
        for (int i = 0; i < 16; i++) code.val[comp][i] = $urandom_range((1 << mid_keep(comp)) - 1);
      end
      ModeTwo: begin
        code.two = !SPARSE && $urandom_range(2) != 0;
        code.map = code.two ? $urandom_range(16'hffff) : 0;
        for (int comp = 0; comp < 3; comp++) begin
          code.val[comp][0] = random_color(comp);
          code.val[comp][1] = code.two ? random_color(comp) : 0;
        end
      end
      default: begin
        if (code.mode == ModeBp) code.offset = $urandom_range(31);
        for (int comp = 0; comp < 3; comp++)
        for (int i = 0; i < 16; i++) begin
          code.val[comp][i] = ALL_DPCM ? $urandom_range(3) : random_level(code.k[comp][i/4]);
        end
      end
    endcase
    return code;
  endfunction

  // ---------------------------------------------------------------------------
  // Costly segment starts
  // ---------------------------------------------------------------------------

  function automatic int value_length(int m, int k);
    return (m >> k) < 8 ? (m >> k) + 1 + k : 8 + Wm;
  endfunction

  function automatic int cost_cap(int qp);
    return qp <= N - 2 ? 16 * (3 * N + 2) : 48 * BPP;
  endfunction

  function automatic code_t flat_code(code_t start);
    code_t code;
    code      = '{default: 0};
    code.qp   = start.qp;
    code.k    = start.k;
    code.mode = ModeTwo;
    for (int comp = 0; comp < 3; comp++) code.val[comp][0] = random_color(comp);
    return code;
  endfunction

  // A transform block escapes every value of groups 0 and 1 (front) or of
  // group 3, so that the step draws two slots per component. The smallest
  // escaping level raises k by four, and a group whose k is too large for an
  // escape takes the largest level instead. Escapes are dropped from the back
  // until the block fits the allowance, and a flat block is the fallback.
  function automatic code_t heavy_code(code_t start, bit front, int allowance);
    code_t code;
    int    cost;
    code      = '{default: 0};
    code.qp   = start.qp;
    code.k    = start.k;
    code.mode = ModeXform;
    cost      = 2;
    for (int comp = 0; comp < 3; comp++) begin
      for (int i = 0; i < 16; i++) begin
        int k;
        k = code.k[comp][i/4];
        if (front ? i < 8 : i >= 12) code.val[comp][i] = k <= N ? 1 << (k + 3) : (1 << Wm) - 1;
        cost += value_length(code.val[comp][i], k);
      end
    end
    for (int i = 15; i >= 0; i--) begin
      for (int comp = 2; comp >= 0; comp--) begin
        int k;
        k = code.k[comp][i/4];
        if (cost > allowance && code.val[comp][i] != 0) begin
          cost -= value_length(code.val[comp][i], k) - value_length(0, k);
          code.val[comp][i] = 0;
        end
      end
    end
    return cost > allowance ? flat_code(start) : code;
  endfunction

  // Segment starts and ends costly, flat blocks between them to save budget
  function automatic code_t segment_code(code_t start, int n, int row_blocks, int allowance);
    if (n % row_blocks == 0) return heavy_code(start, 1'b1, allowance);
    if (n % row_blocks == row_blocks - 1) return heavy_code(start, 1'b0, allowance);
    return $urandom_range(3) == 0 ? random_code(start) : flat_code(start);
  endfunction

  // Writes the block's bits and fills in lengths and cost
  function automatic code_t code_bits(code_t code);
    int mark;
    mark = stream[0].size();
    case (code.mode)
      ModeXform: put(0, 0, 2);
      ModeDpcm:  put(0, 2, 2);
      ModeBp: begin
        put(0, 1, 2);
        put(0, code.offset, 5);
      end
      ModeMid:   put(0, 3, 3);
      default: begin
        put(0, 7, 3);
        put(0, code.two, 1);
        if (code.two) put(0, code.map, 16);
      end
    endcase
    code.hdr_len = stream[0].size() - mark;
    code.cost    = code.hdr_len;
    for (int g = 0; g < 4; g++) begin
      for (int comp = 0; comp < 3; comp++) begin
        mark = stream[comp+1].size();
        case (code.mode)
          ModeMid: begin
            for (int v = 0; v < 4; v++) put(comp + 1, code.val[comp][4*g+v], mid_keep(comp));
          end
          ModeTwo: begin
            if (g == 0) begin
              put(comp + 1, code.val[comp][0], comp_bits(comp));
              if (code.two) put(comp + 1, code.val[comp][1], comp_bits(comp));
            end
          end
          default: begin
            for (int v = 0; v < 4; v++)
            void'(rice_put(comp + 1, code.val[comp][4*g+v], code.k[comp][g]));
          end
        endcase
        code.len[comp][g] = stream[comp+1].size() - mark;
        code.cost += code.len[comp][g];
      end
    end
    return code;
  endfunction

  function automatic int step_length(code_t code, int sub, int g);
    if (sub == 0) return g == 0 ? code.hdr_len : 0;
    return code.len[sub-1][g];
  endfunction

  function automatic void encode_slice(int slice, int blocks);
    int           fill       [4];
    int           words      [4];
    int           mark       [4];
    int           owner      [$];
    int           owner_word [$];
    int           used;
    int           allowance;
    bit           over_cap;
    int           slot;
    int           row_blocks;
    code_t        code;
    code_t        start;
    byte unsigned word_byte;

    encoded[slice].delete();
    for (int sub = 0; sub < 4; sub++) stream[sub].delete();
    used = 0;
    row_blocks = blocks / Segments;
    rc_fullness.delete();
    for (int n = 0; n < blocks; n++) begin
      for (int sub = 0; sub < 4; sub++) mark[sub] = stream[sub].size();
      start = block_start('{default: 0}, n, row_blocks);
      allowance = Budget - used - ReserveF * (blocks - n - 1) - Tail;
      if (HEAVY) begin
        if (cost_cap(start.qp) < allowance) allowance = cost_cap(start.qp);
        code = code_bits(segment_code(start, n, row_blocks, allowance));
      end else begin
        code = code_bits(random_code(start));
      end
      over_cap = HEAVY && code.mode <= ModeBp && code.cost > cost_cap(code.qp);
      if (code.cost > allowance || over_cap) begin
        for (int sub = 0; sub < 4; sub++) begin
          while (stream[sub].size() > mark[sub]) void'(stream[sub].pop_back());
        end
        code = start;
        code.mode = ModeMid;
        for (int comp = 0; comp < 3; comp++)
        for (int i = 0; i < 16; i++) code.val[comp][i] = $urandom_range((1 << mid_keep(comp)) - 1);
        code = code_bits(code);
      end
      used += code.cost;
      block_finish(code, n, row_blocks);
      encoded[slice].push_back(code);
    end

    // slot owners by the decoder model
    slot = 0;
    for (int sub = 0; sub < 4; sub++) begin
      fill[sub]  = 0;
      words[sub] = 0;
    end
    for (int n = 0; n < encoded[slice].size(); n++) begin
      for (int g = 0; g < 4; g++) begin
        for (int sub = (g == 0 ? 0 : 1); sub < 4; sub++) begin
          while (fill[sub] < (sub == 0 ? 20 : GroupMax) && slot < Slots) begin
            owner.push_back(sub);
            owner_word.push_back(words[sub]);
            words[sub]++;
            slot++;
            fill[sub] += 48;
          end
        end
        for (int sub = (g == 0 ? 0 : 1); sub < 4; sub++) begin
          fill[sub] -= step_length(encoded[slice][n], sub, g);
          if (fill[sub] < 0) begin
            $fatal(1, "reference encoder ran short in slice %0d block %0d", slice, n);
          end
        end
      end
    end

    for (int i = 0; i < SliceBytes; i++) mem[slice*SliceBytes+i] = 8'h00;
    foreach (owner[i]) begin
      for (int b = 0; b < 6; b++) begin
        word_byte = 0;
        for (int j = 0; j < 8; j++) begin
          int position;
          position = 48 * owner_word[i] + 8 * b + j;
          if (position < stream[owner[i]].size()) word_byte[j] = stream[owner[i]][position];
        end
        mem[slice*SliceBytes+6*i+b] = word_byte;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference decoder
  // ---------------------------------------------------------------------------

  bits_t ref_funnel[4];
  bit    ref_short;

  function automatic int take(int sub, int width);
    int value;
    value = 0;
    for (int b = 0; b < width; b++) begin
      if (ref_funnel[sub].size() == 0) begin
        ref_short = 1'b1;
      end else if (ref_funnel[sub].pop_front()) begin
        value |= 1 << b;
      end
    end
    return value;
  endfunction

  int rice_length;

  function automatic int take_rice(int sub, int k);
    int ones;
    ones = 0;
    while (ones < 8 && take(sub, 1) == 1) ones++;
    if (ones < 8) begin
      rice_length += ones + 1 + k;
      return (ones << k) | take(sub, k);
    end
    rice_length += 8 + Wm;
    return take(sub, Wm);
  endfunction

  code_t decoded[$];
  int    overruns;
  int    draw_block;
  int    draw_start;

  function automatic void decode_slice(int slice, int blocks);
    int slot;
    int row_blocks;
    decoded.delete();
    slot = 0;
    row_blocks = blocks / Segments;
    rc_fullness.delete();
    for (int sub = 0; sub < 4; sub++) ref_funnel[sub].delete();
    for (int n = 0; n < blocks; n++) begin
      code_t code;
      int    first_slot;
      code = block_start('{default: 0}, n, row_blocks);
      first_slot = slot;
      for (int g = 0; g < 4; g++) begin
        if (g == 3 && n % row_blocks == 0 && slot - first_slot > draw_start) begin
          draw_start = slot - first_slot;
        end
        for (int sub = (g == 0 ? 0 : 1); sub < 4; sub++) begin
          while (ref_funnel[sub].size() < (sub == 0 ? 20 : GroupMax) && 48 * (slot + 1) <= Budget)
          begin
            for (int b = 0; b < 48; b++) begin
              ref_funnel[sub].push_back(mem[slice*SliceBytes+6*slot+b/8][b%8]);
            end
            slot++;
          end
        end
        ref_short = 1'b0;
        if (g == 0) begin
          if (take(0, 1) == 0) begin
            code.mode    = take(0, 1) ? ModeDpcm : ModeXform;
            code.hdr_len = 2;
          end else if (take(0, 1) == 0) begin
            code.mode    = ModeBp;
            code.offset  = take(0, 5);
            code.hdr_len = 7;
          end else if (take(0, 1) == 0) begin
            code.mode    = ModeMid;
            code.hdr_len = 3;
          end else begin
            code.mode    = ModeTwo;
            code.two     = take(0, 1);
            code.map     = code.two ? take(0, 16) : 0;
            code.hdr_len = code.two ? 20 : 4;
          end
          code.cost = code.hdr_len;
        end
        for (int comp = 0; comp < 3; comp++) begin
          int length;
          length = 0;
          case (code.mode)
            ModeMid: begin
              for (int v = 0; v < 4; v++) code.val[comp][4*g+v] = take(comp + 1, mid_keep(comp));
              length = 4 * mid_keep(comp);
            end
            ModeTwo: begin
              if (g == 0) begin
                code.val[comp][0] = take(comp + 1, comp_bits(comp));
                length = comp_bits(comp);
                if (code.two) begin
                  code.val[comp][1] = take(comp + 1, comp_bits(comp));
                  length += comp_bits(comp);
                end
              end
            end
            default: begin
              rice_length = 0;
              for (int v = 0; v < 4; v++) begin
                code.val[comp][4*g+v] = take_rice(comp + 1, code.k[comp][g]);
              end
              length = rice_length;
            end
          endcase
          code.len[comp][g] = length;
          code.cost += length;
        end
        if (ref_short) overruns++;
      end
      if (slot - first_slot > draw_block) draw_block = slot - first_slot;
      block_finish(code, n, row_blocks);
      decoded.push_back(code);
    end
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  import "DPI-C" function void sch_dp_table(
    input int index,
    input int threshold,
    input int qp
  );
  import "DPI-C" function int sch_dp_config(
    input int frame_w,
    input int frame_h,
    input int slice_w,
    input int slice_h,
    input int depth,
    input int bpp,
    input int qp_init,
    input int has_bp
  );
  import "DPI-C" function void sch_dp_image(input int kind);
  import "DPI-C" function int sch_dp_known_issue(input string text);
  import "DPI-C" function void sch_dp_wave(
    input int x_thousandths,
    input int y_thousandths,
    input int shift
  );
  import "DPI-C" function int sch_dp_encode(input int seed);
  import "DPI-C" function void sch_dp_resize(input int bytes);
  import "DPI-C" function void sch_dp_set_byte(
    input int address,
    input int value
  );
  import "DPI-C" function int sch_dp_decode();
  import "DPI-C" function int sch_dp_overrun();
  import "DPI-C" function int sch_dp_trace(
    input  int i,
    output int slice,
    output int n,
    output int mode,
    output int two,
    output int map,
    output int param,
    output int qp,
    output int header_bits,
    output int bits
  );
  import "DPI-C" function int sch_dp_trace_level(
    input int i,
    input int comp,
    input int index
  );
  import "DPI-C" function int sch_dp_trace_k(
    input int i,
    input int comp,
    input int group
  );
  import "DPI-C" function int sch_dp_trace_group_bits(
    input int i,
    input int comp,
    input int group
  );
  import "DPI-C" function int sch_dp_byte(input int address);
  import "DPI-C" function int sch_dp_trace_recon(
    input int i,
    input int pixel
  );
  import "DPI-C" function int sch_dp_pixel(
    input int x,
    input int y
  );
  import "DPI-C" function int sch_dp_block(
    input  int slice,
    input  int n,
    output int mode,
    output int two,
    output int param,
    output int qp,
    output int bits,
    output int header_bits
  );
  import "DPI-C" function int sch_dp_group_bits(
    input int slice,
    input int n,
    input int comp,
    input int group
  );

  int model_blocks;
  int model_checked;
  int model_modes[5];

  // A model frame comes from the model, while a corrupted image or one that
  // the reference coder wrote goes to it, so that the model decodes every run
  function automatic void model_frame();
    int size;
    for (int i = 0; i < 16; i++) sch_dp_table(i, qpt_th[i], qpt_qp[i]);
    if (sch_dp_config(FRAME_W, FRAME_H, SLICE_W, SLICE_H, N, BPP, QP_INIT, SCH_HAS_BP) == 0) begin
      $fatal(1, "the model refuses the configuration");
    end
    if (CORRUPT || !MODEL) begin
      sch_dp_resize(mem.size());
      foreach (mem[i]) sch_dp_set_byte(i, mem[i]);
    end else begin
      sch_dp_image(EDGES ? 2 : (WAVE ? 1 : 0));
      sch_dp_wave(WAVE_X, WAVE_Y, WAVE_SHIFT);
      size = sch_dp_encode($urandom());
      if (size < mem.size()) $fatal(1, "the model wrote %0d bytes of %0d", size, mem.size());
      foreach (mem[i]) mem[i] = 8'(sch_dp_byte(i));
    end
    if (sch_dp_decode() != FrameBlocks) $fatal(1, "the model traced the wrong number of blocks");
    if (!CORRUPT && sch_dp_overrun() != 0) $fatal(1, "the model overran its own frame");
  endfunction

  // The parsed block against the model's decoder trace, entry by entry in
  // coding order
  task automatic model_check_block(int index);
    int slice;
    int n;
    int mode;
    int two;
    int map;
    int param;
    int qp;
    int header_bits;
    int bits;
    if (sch_dp_trace(index, slice, n, mode, two, map, param, qp, header_bits, bits) == 0) begin
      fail($sformatf("block %0d is past the model's trace", index));
      return;
    end
    if (int'(dblk.tag.slice) != slice || int'(dblk.tag.n) != n || int'(dblk.code.mode) != mode
        || int'(dblk.cost) != bits || int'(dblk.code.hdr_len) != header_bits
        || int'(dblk.qp) != qp || (mode == ModeTwo && int'(dblk.code.two) != two)
        || (mode == ModeTwo && two != 0 && int'(dblk.code.map) != map)
        || (mode == ModeBp && int'(dblk.code.offset) != param + 16)) begin
      fail($sformatf(
           "block %0d slice %0d n %0d mode %0d two %0d map %h offset %0d qp %0d header %0d cost %0d, model slice %0d n %0d: %0d %0d %h %0d %0d %0d %0d",
           index,
           dblk.tag.slice,
           dblk.tag.n,
           dblk.code.mode,
           dblk.code.two,
           dblk.code.map,
           dblk.code.offset,
           dblk.qp,
           dblk.code.hdr_len,
           dblk.cost,
           slice,
           n,
           mode,
           two,
           map,
           param + 16,
           qp,
           header_bits,
           bits
           ));
    end
    for (int comp = 0; comp < 3; comp++) begin
      for (int g = 0; g < 4; g++) begin
        if (int'(dblk.code.comp[comp].k[g]) != sch_dp_trace_k(
                index, comp, g
            ) || int'(dblk.code.comp[comp].len[g]) != sch_dp_trace_group_bits(
                index, comp, g
            )) begin
          fail($sformatf(
               "block %0d comp %0d group %0d k %0d len %0d, model %0d %0d",
               index,
               comp,
               g,
               dblk.code.comp[comp].k[g],
               dblk.code.comp[comp].len[g],
               sch_dp_trace_k(
                   index, comp, g
               ),
               sch_dp_trace_group_bits(
                   index, comp, g
               )
               ));
        end
      end
      for (int i = 0; i < 16; i++) begin
        int level;
        level = sch_dp_trace_level(index, comp, i);
        // a flat block's second colour is not parsed
        if (mode == ModeTwo && two == 0 && i == 1) level = 0;
        if (int'({dblk.high[comp][i], dblk.code.comp[comp].val[i]}) != level) begin
          fail($sformatf(
               "block %0d comp %0d level %0d is %0d, model %0d",
               index,
               comp,
               i,
               {
                 dblk.high[comp][i], dblk.code.comp[comp].val[i]
               },
               level
               ));
        end
      end
    end
    model_checked++;
  endtask

  // The testbench decoder is held to every field the model reports
  function automatic void model_compare(int slice, int n, code_t code);
    int mode;
    int two;
    int param;
    int qp;
    int bits;
    int header_bits;
    if (sch_dp_block(slice, n, mode, two, param, qp, bits, header_bits) == 0) begin
      $fatal(1, "the model has no slice %0d block %0d", slice, n);
    end
    model_blocks++;
    model_modes[mode]++;
    if (code.mode != mode || (mode == ModeTwo && code.two != two)
        || (mode == ModeBp && code.offset != param + 16) || code.qp != qp || code.cost != bits
        || code.hdr_len != header_bits) begin
      $fatal(
          1,
          "slice %0d block %0d: reference decoder mode %0d two %0d offset %0d qp %0d cost %0d header %0d, model %0d %0d %0d %0d %0d %0d",
          slice, n, code.mode, code.two, code.offset, code.qp, code.cost, code.hdr_len, mode, two,
          param + 16, qp, bits, header_bits);
    end
    for (int comp = 0; comp < 3; comp++) begin
      for (int g = 0; g < 4; g++) begin
        if (code.len[comp][g] != sch_dp_group_bits(slice, n, comp, g)) begin
          $fatal(1, "slice %0d block %0d comp %0d group %0d: reference length %0d, model %0d",
                 slice, n, comp, g, code.len[comp][g], sch_dp_group_bits(slice, n, comp, g));
        end
      end
    end
  endfunction

  // ===========================================================================
  // Expected frame
  // ===========================================================================

  typedef struct {
    sch_tag_t tag;
    code_t    code;
    int       y[16];
    int       co[16];
    int       cg[16];
    bit       wide;
  } expect_t;

  expect_t expected        [ $];
  int      frame_overruns;
  int      frame_bp_blocks;
  int      qp_moved;
  int      qp_clamped;
  int      k_carried;
  int      dpcm_blocks;
  int      image_r         [];
  int      image_g         [];
  int      image_b         [];
  int      wide_blocks;
  int      wide_total;

  function automatic int clamp_pixel(int value);
    if (value < 0) return 0;
    if (value > (1 << N) - 1) return (1 << N) - 1;
    return value;
  endfunction

  function automatic longint block_key(int slice, int n);
    return longint'(slice) * (longint'(1) << BlockNumW) + n;
  endfunction

  // Reconstruction of block index of the model's decoder trace
  function automatic expect_t rebuild(expect_t entry, int index);
    int slice;
    int n;
    int mode;
    int two;
    int map;
    int param;
    int qp;
    int header_bits;
    int bits;
    if (sch_dp_trace(index, slice, n, mode, two, map, param, qp, header_bits, bits) == 0) begin
      $fatal(1, "block %0d is past the model's trace", index);
    end
    if (slice != int'(entry.tag.slice) || n != int'(entry.tag.n) || mode != entry.code.mode) begin
      $fatal(1, "block %0d: reference slice %0d n %0d mode %0d, model %0d %0d %0d", index,
             entry.tag.slice, entry.tag.n, entry.code.mode, slice, n, mode);
    end
    entry.wide = 1'b0;
    for (int comp = 0; comp < 3; comp++) begin
      for (int i = 0; i < 16; i++) begin
        if (sch_dp_trace_level(index, comp, i) >= 1 << ValW) entry.wide = 1'b1;
      end
    end
    for (int i = 0; i < 16; i++) begin
      logic [31:0] word;
      word        = 32'(sch_dp_trace_recon(index, i));
      entry.y[i]  = int'(word[9:0]);
      entry.co[i] = int'($signed(word[20:10]));
      entry.cg[i] = int'($signed(word[31:21]));
    end
    return entry;
  endfunction

  function automatic void build_expected();
    code_t slice_codes[][$];
    expected.delete();
    frame_overruns  = 0;
    frame_bp_blocks = 0;
    qp_moved        = 0;
    qp_clamped      = 0;
    k_carried       = 0;
    dpcm_blocks     = 0;
    slice_codes     = new[Spr * Sr];
    draw_block      = 0;
    draw_start      = 0;
    for (int s = 0; s < Spr * Sr; s++) begin
      int blocks;
      blocks   = (slice_width(s % Spr) / 8) * Segments;
      overruns = 0;
      decode_slice(s, blocks);
      slice_codes[s] = decoded;
      frame_overruns += overruns;
      if (MODEL) begin
        for (int n = 0; n < slice_codes[s].size(); n++) model_compare(s, n, slice_codes[s][n]);
        if (!CORRUPT && overruns != 0) $fatal(1, "reference decoder overran model slice %0d", s);
      end else if (!CORRUPT) begin
        for (int n = 0; n < slice_codes[s].size(); n++) begin
          if (slice_codes[s][n] != encoded[s][n]) begin
            $fatal(1, "reference decoder disagrees with encoder: slice %0d block %0d", s, n);
          end
        end
        if (overruns != 0) $fatal(1, "reference decoder overran encoded slice %0d", s);
      end
    end
    image_r = new[FRAME_W * FRAME_H];
    image_g = new[FRAME_W * FRAME_H];
    image_b = new[FRAME_W * FRAME_H];
    wide_blocks = 0;
    for (int r = 0; r < Sr; r++) begin
      for (int j = 0; j < Segments; j++) begin
        int x0;
        x0 = 0;
        for (int c = 0; c < Spr; c++) begin
          int blocks;
          blocks = slice_width(c) / 8;
          for (int col = 0; col < blocks; col++) begin
            expect_t entry;
            entry.tag              = '0;
            entry.tag.slice        = SliceIdxW'(r * Spr + c);
            entry.tag.slice_col    = SliceColW'(c);
            entry.tag.slice_row    = SliceRowW'(r);
            entry.tag.col          = BlockColW'(col);
            entry.tag.slice_x0     = BlockColW'(x0);
            entry.tag.slice_blocks = BlockColW'(blocks);
            entry.tag.row          = BlockRowW'(j);
            entry.tag.n            = BlockNumW'(j * blocks + col);
            entry.tag.nb           = BlockNumW'(blocks * Segments);
            entry.tag.seg_first    = col == 0;
            entry.tag.seg_last     = col == blocks - 1;
            entry.tag.slice_last   = col == blocks - 1 && j == Segments - 1;
            entry.tag.row_last     = entry.tag.slice_last && c == Spr - 1;
            entry.tag.frame_last   = entry.tag.row_last && r == Sr - 1;
            entry.code             = slice_codes[r*Spr+c][j*blocks+col];
            entry                  = rebuild(entry, expected.size());
            if (entry.wide) wide_blocks++;
            if (entry.code.mode == ModeBp) frame_bp_blocks++;
            if (entry.code.mode == ModeDpcm) dpcm_blocks++;
            if (entry.code.qp != QP_INIT) qp_moved++;
            for (int comp = 0; comp < 3; comp++) begin
              for (int g = 0; g < 4; g++) begin
                if (j != 0 && entry.code.k[comp][g] != k_default(comp, entry.code.qp)) k_carried++;
              end
            end
            for (int i = 0; i < 16; i++) begin
              int t;
              int index;
              int modelled;
              index = (2 * (r * Segments + j) + i / 8) * FRAME_W + 8 * (x0 + col) + i % 8;
              t = entry.y[i] - (entry.cg[i] >>> 1);
              image_g[index] = clamp_pixel(entry.cg[i] + t);
              image_b[index] = clamp_pixel(t - (entry.co[i] >>> 1));
              image_r[index] = clamp_pixel(t - (entry.co[i] >>> 1) + entry.co[i]);
              modelled = sch_dp_pixel(index % FRAME_W, index / FRAME_W);
              if ((image_r[index] | image_g[index] << 10 | image_b[index] << 20) != modelled) begin
                $fatal(1, "pixel %0d,%0d: colour conversion disagrees with the model",
                       index % FRAME_W, index / FRAME_W);
              end
            end
            expected.push_back(entry);
          end
          x0 += blocks;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Frame memory responder
  // ===========================================================================

  typedef struct {
    logic [127:0] data;
    logic         last;
    logic [4:0]   tag;
    int unsigned  due;
    bit           burst_end;
  } beat_t;

  beat_t       beats          [ $];
  int          open_row;
  int          next_beat      [];
  int          rows_seen_open;
  int unsigned commands;
  int unsigned slices_cut;
  int unsigned release_cycle;
  int unsigned row_ends_held;

  task automatic memory_reset();
    beats.delete();
    agent_commands.delete();
    agent_beats.delete();
    agent_open = 0;
    open_row   = 0;
    foreach (next_beat[s]) next_beat[s] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Agent read path
  // ---------------------------------------------------------------------------

  // A command waits in the queue until its bursts issue, one a clock, each
  // only while fewer than AgentOpen bursts are open. A command that crosses a
  // 4 KB page issues as two bursts. A burst stays open until the parser takes
  // its last beat, which is up to two beats later than in the agent, whose
  // beat FIFO is not modelled.
  typedef struct {
    bit marker;
    int beats;
    int first;
  } agent_command_t;

  agent_command_t agent_commands[$];
  beat_t          agent_beats   [$];
  int             agent_open;

  function automatic int agent_reads();
    int count;
    count = 0;
    foreach (agent_commands[i]) if (!agent_commands[i].marker) count++;
    return count;
  endfunction

  task automatic agent_issue();
    int length;
    if (agent_commands.size() == 0) return;
    if (agent_commands[0].marker) begin
      void'(agent_commands.pop_front());
      return;
    end
    if (agent_open >= AgentOpen) return;
    length = agent_commands[0].first;
    for (int b = 0; b < length; b++) begin
      beat_t beat;
      beat           = agent_beats.pop_front();
      beat.due       = cycle + LATENCY;
      beat.burst_end = b == length - 1;
      beats.push_back(beat);
    end
    agent_open++;
    agent_commands[0].beats -= length;
    agent_commands[0].first = agent_commands[0].beats;
    if (agent_commands[0].beats == 0) void'(agent_commands.pop_front());
  endtask

  // Runs of valid and of no valid, each of 1 to twice its mean minus one
  // clocks
  bit pace_on;
  int pace_left;

  task automatic pace_step();
    if (pace_left == 0) begin
      pace_on = !pace_on;
      pace_left = pace_on ? $urandom_range(2 * PACE_ON - 1, 1) :
          $urandom_range(2 * PACE_OFF - 1, 1);
    end
    pace_left--;
  endtask

  bit trace;

  task automatic memory_command();
    if (trace) begin
      $display("TRACE %0d: cmd %s slice %0d row %0d beat %0d len %0d tag %0d", cycle,
               rd.cmd_type.name(), rd.cmd_slice, rd.cmd_row, rd.cmd_beat, rd.cmd_len, rd.cmd_tag);
    end
    if (rd.cmd_type == RdRowEnd) begin
      if (int'(rd.cmd_row) != open_row) begin
        fail($sformatf("RdRowEnd for row %0d while row %0d is open", rd.cmd_row, open_row));
      end
      open_row++;
      if (Paced) agent_commands.push_back('{marker: 1'b1, beats: 0, first: 0});
      return;
    end
    commands++;
    if (int'(rd.cmd_row) < open_row || int'(rd.cmd_row) > open_row + 1) begin
      fail($sformatf("read of row %0d with row %0d the oldest open", rd.cmd_row, open_row));
    end
    if (int'(rd.cmd_row) == open_row + 1) rows_seen_open = 2;
    if (int'(rd.cmd_slice) != int'(rd.cmd_row) * Spr + int'(rd.cmd_tag)) begin
      fail($sformatf("read of slice %0d for row %0d tag %0d", rd.cmd_slice, rd.cmd_row, rd.cmd_tag
           ));
    end
    if (int'(rd.cmd_beat) + int'(rd.cmd_len) + 1 > SliceBeats) begin
      fail($sformatf(
           "read past the budget: beat %0d len %0d of %0d", rd.cmd_beat, rd.cmd_len, SliceBeats));
    end
    if (int'(rd.cmd_slice) >= Spr * Sr) begin
      fail($sformatf("read of slice %0d outside the frame", rd.cmd_slice));
      return;
    end
    if (int'(rd.cmd_beat) != next_beat[rd.cmd_slice]) begin
      fail($sformatf(
           "slice %0d read at beat %0d, expected %0d",
           rd.cmd_slice,
           rd.cmd_beat,
           next_beat[rd.cmd_slice]
           ));
    end
    next_beat[rd.cmd_slice] = int'(rd.cmd_beat) + int'(rd.cmd_len) + 1;
    for (int b = 0; b <= int'(rd.cmd_len); b++) begin
      beat_t beat;
      for (int i = 0; i < 16; i++) begin
        int address;
        address = int'(rd.cmd_slice) * SliceBytes + 16 * (int'(rd.cmd_beat) + b) + i;
        beat.data[8*i+:8] = address < mem.size() ? mem[address] : 8'hxx;
      end
      beat.last      = b == int'(rd.cmd_len);
      beat.tag       = rd.cmd_tag;
      beat.due       = cycle + LATENCY;
      beat.burst_end = 1'b0;
      if (Paced) agent_beats.push_back(beat);
      else beats.push_back(beat);
    end

    // page split from the beat address of a frame memory at address 0
    if (Paced) begin
      int page_left;
      page_left = 256 - (int'(rd.cmd_slice) * SliceBeats + int'(rd.cmd_beat)) % 256;
      agent_commands.push_back(
          '{marker: 1'b0, beats: int'(rd.cmd_len) + 1,
          first: page_left < int'(rd.cmd_len) + 1 ? page_left : int'(rd.cmd_len) + 1});
    end
  endtask

  // ===========================================================================
  // Monitors
  // ===========================================================================

  int unsigned blocks_seen;
  int unsigned recs_seen;
  int unsigned beats_seen;
  int unsigned frames_started;
  int unsigned frames_done;
  int unsigned frames_checked;
  int unsigned overruns_seen;
  int unsigned bp_seen;
  int unsigned first_block_cycle;
  int unsigned last_block_cycle;
  int unsigned first_beat_cycle;
  int unsigned last_beat_cycle;
  int unsigned blocks_total;
  int unsigned overruns_total;
  logic        decoder_busy;
  logic        allow;
  logic        checking;
  logic        was_reset = 1'b0;
  int unsigned steady_lost;
  int unsigned steady_gaps;
  int unsigned steady_held;
  int unsigned frame_start_cycle;
  int unsigned frame_end_cycle;
  int unsigned queue_full_clocks;
  int unsigned open_limit_clocks;
  int unsigned ends_full;

  task automatic check_block();
    expect_t entry;
    if (blocks_seen >= expected.size()) begin
      fail("block beyond the frame");
      return;
    end
    entry = expected[blocks_seen];
    if (MODEL) model_check_block(blocks_seen);
    if (dblk.tag !== entry.tag) begin
      fail($sformatf("block %0d tag %p, expected %p", blocks_seen, dblk.tag, entry.tag));
    end
    if (int'(dblk.code.mode) != entry.code.mode || dblk.code.two !== entry.code.two
        || int'(dblk.code.map) != entry.code.map || int'(dblk.code.offset) != entry.code.offset
        || int'(dblk.code.hdr_len) != entry.code.hdr_len || dblk.code.pred !== '0) begin
      fail($sformatf(
           "block %0d header mode %0d two %b map %h offset %0d len %0d, expected %0d %b %h %0d %0d",
           blocks_seen,
           dblk.code.mode,
           dblk.code.two,
           dblk.code.map,
           dblk.code.offset,
           dblk.code.hdr_len,
           entry.code.mode,
           entry.code.two,
           entry.code.map,
           entry.code.offset,
           entry.code.hdr_len
           ));
    end
    for (int comp = 0; comp < 3; comp++) begin
      for (int i = 0; i < 16; i++) begin
        if (int'({dblk.high[comp][i], dblk.code.comp[comp].val[i]}) != entry.code.val[comp][i]) begin
          fail($sformatf(
               "block %0d comp %0d value %0d is %0d, expected %0d",
               blocks_seen,
               comp,
               i,
               {
                 dblk.high[comp][i], dblk.code.comp[comp].val[i]
               },
               entry.code.val[comp][i]
               ));
        end
      end
      for (int g = 0; g < 4; g++) begin
        if (int'(dblk.code.comp[comp].len[g]) != entry.code.len[comp][g]
            || int'(dblk.code.comp[comp].k[g]) != entry.code.k[comp][g]) begin
          fail($sformatf(
               "block %0d comp %0d group %0d len %0d k %0d, expected %0d %0d",
               blocks_seen,
               comp,
               g,
               dblk.code.comp[comp].len[g],
               dblk.code.comp[comp].k[g],
               entry.code.len[comp][g],
               entry.code.k[comp][g]
               ));
        end
      end
    end
    if (int'(dblk.cost) != entry.code.cost || int'(dblk.qp) != entry.code.qp) begin
      fail($sformatf(
           "block %0d cost %0d qp %0d, expected %0d %0d",
           blocks_seen,
           dblk.cost,
           dblk.qp,
           entry.code.cost,
           entry.code.qp
           ));
    end
  endtask

  task automatic check_rec();
    expect_t entry;
    int      qp;
    if (recs_seen >= expected.size()) begin
      fail("reconstruction beyond the frame");
      return;
    end
    entry = expected[recs_seen];
    qp = entry.code.mode == ModeMid ? QpMax : (entry.code.mode == ModeTwo ? 0 : entry.code.qp);
    if (rec.tag !== entry.tag || int'(rec.mode) != entry.code.mode || int'(rec.qp) != qp) begin
      fail($sformatf("reconstruction %0d tag, mode %0d or qp %0d wrong", recs_seen, rec.mode, rec.qp
           ));
    end
    for (int i = 0; i < 16; i++) begin
      if (int'(rec.pix[i].y) != entry.y[i] || int'(rec.pix[i].co) != entry.co[i]
          || int'(rec.pix[i].cg) != entry.cg[i]) begin
        fail($sformatf(
             "reconstruction %0d pixel %0d is %0d %0d %0d, expected %0d %0d %0d",
             recs_seen,
             i,
             rec.pix[i].y,
             rec.pix[i].co,
             rec.pix[i].cg,
             entry.y[i],
             entry.co[i],
             entry.cg[i]
             ));
      end
    end
  endtask

  task automatic check_beat();
    int line;
    int x;
    if (beats_seen >= FrameBeats) begin
      fail("output beat beyond the frame");
      return;
    end
    line = 4 * beats_seen / FRAME_W;
    x    = 4 * beats_seen % FRAME_W;
    if (axis.tuser[TuserSof] !== (beats_seen == 0)
        || axis.tuser[TuserEol] !== (x + 4 == FRAME_W)) begin
      fail($sformatf("beat %0d flags %b", beats_seen, axis.tuser));
    end
    for (int p = 0; p < 4; p++) begin
      int index;
      index = line * FRAME_W + x + p;
      if (axis.tdata[30*p+:30] !== {10'(image_b[index]), 10'(image_g[index]), 10'(image_r[index])})
      begin
        fail($sformatf(
             "pixel %0d,%0d is %h, expected %0d %0d %0d",
             x + p,
             line,
             axis.tdata[30*p+:30],
             image_r[index],
             image_g[index],
             image_b[index]
             ));
      end
    end
    if (ctl.dec_frame_done !== (beats_seen == FrameBeats - 1)) begin
      fail($sformatf("frame done %b on beat %0d", ctl.dec_frame_done, beats_seen));
    end
  endtask

  task automatic frame_close();
    if (blocks_seen != expected.size() || recs_seen != expected.size()
        || beats_seen != FrameBeats) begin
      fail($sformatf(
           "frame ended after %0d blocks, %0d reconstructions, %0d beats",
           blocks_seen,
           recs_seen,
           beats_seen
           ));
    end
    if (overruns_seen != frame_overruns) begin
      fail($sformatf("%0d overrun pulses, expected %0d", overruns_seen, frame_overruns));
    end
    if (!SCH_HAS_BP && bp_seen != frame_bp_blocks) begin
      fail($sformatf("%0d block-prediction flags, expected %0d", bp_seen, frame_bp_blocks));
    end
    // With the hold the last row end can still wait, and the frame start
    // check finds it if it is still there then. Behind paced reads it can
    // wait for the agent past the last beat, and the next frame start must
    // find it taken.
    if (open_row != Sr && !(ROW_END_HOLD && open_row == Sr - 1 && rd.cmd_valid
                             && rd.cmd_type == RdRowEnd) && !(Paced && open_row == Sr - 1)) begin
      fail($sformatf("frame ended with row %0d open", open_row));
    end
    foreach (next_beat[s]) begin
      if (next_beat[s] < SliceBeats) slices_cut++;
    end
    if (THROUGHPUT) begin
      int unsigned block_span;
      int unsigned beat_span;
      block_span = last_block_cycle - first_block_cycle;
      beat_span  = last_beat_cycle - first_beat_cycle;
      $display("INFO sch_dec_parse_tb: %0d blocks in %0d cycles, %0d beats in %0d cycles",
               expected.size(), block_span, FrameBeats - FRAME_W / 4, beat_span);
      $display("INFO sch_dec_parse_tb: %0d.%02d cycles per block",
               block_span / (expected.size() - 1),
               (100 * block_span / (expected.size() - 1)) % 100);
      if (block_span > 4 * expected.size() + expected.size() / 25 + 16) begin
        fail($sformatf(
             "parse took too long (%0d cycles for %0d blocks)", block_span, expected.size()));
      end
      // line 0 of the first block row leaves at the block rate, so it is not timed
      if (STALL_FREE && beat_span != FrameBeats - FRAME_W / 4 - 1) begin
        fail($sformatf(
             "output stalled (%0d clocks in the last %0d beats)",
             beat_span - (FrameBeats - FRAME_W / 4 - 1),
             FrameBeats - FRAME_W / 4
             ));
      end
      if (beat_span > (FrameBeats - FRAME_W / 4) * 26 / 25 + 16) begin
        fail($sformatf(
             "output took too long (%0d cycles for the last %0d beats)",
             beat_span,
             FrameBeats - FRAME_W / 4
             ));
      end
    end
    if (STEADY) begin
      $display(
          "INFO sch_dec_parse_tb: past the first block row %0d clocks lost in %0d gaps, %0d held",
          steady_lost, steady_gaps, steady_held);
      if (steady_held != 0) begin
        fail($sformatf("block stream held past the first block row (%0d clocks)", steady_held));
      end
      if (steady_lost != 0) begin
        fail($sformatf(
             "block stream stalled past the first block row (%0d clocks in %0d gaps)",
             steady_lost,
             steady_gaps
             ));
      end
    end
    blocks_total += blocks_seen;
    overruns_total += overruns_seen;
    frames_checked++;
  endtask

  // Runs just after a rising edge on the values the edge sampled.
  task automatic sample ();
    if (was_reset && !rst_n) begin
      if (rd.cmd_valid !== 1'b0 || rd.r_ready !== 1'b0 || dblk.valid !== 1'b0
          || dpix.valid !== 1'b0 || axis.tvalid !== 1'b0 || rec.valid !== 1'b0
          || ctl.dec_frame_start !== 1'b0) begin
        fail($sformatf(
             "output high in reset: cmd %b r_ready %b blk %b pix %b axis %b rec %b start %b",
             rd.cmd_valid,
             rd.r_ready,
             dblk.valid,
             dpix.valid,
             axis.tvalid,
             rec.valid,
             ctl.dec_frame_start
             ));
      end
    end
    was_reset = !rst_n;
    if (!rst_n) begin
      decoder_busy    = 1'b0;
      checking        = 1'b0;
      frame_end_cycle = cycle;
      memory_reset();
      return;
    end

    if (ctl.dec_frame_start === 1'b1) begin
      if (!allow) fail("frame start while not allowed");
      if (rd.cmd_valid || beats.size() != 0 || agent_reads() != 0) begin
        fail($sformatf(
             "frame start with a read command waiting (%b) or %0d read beats due",
             rd.cmd_valid,
             beats.size() + agent_beats.size()
             ));
      end
      if (Paced && frames_started != 0 && open_row != Sr) begin
        fail($sformatf(
             "frame %0d started with row %0d of frame %0d open",
             frames_started + 1,
             open_row,
             frames_started
             ));
      end
      decoder_busy = 1'b1;
      frames_started++;
      frame_start_cycle = cycle;
      checking          = 1'b1;
      blocks_seen       = 0;
      recs_seen         = 0;
      beats_seen        = 0;
      overruns_seen     = 0;
      bp_seen           = 0;
      steady_lost       = 0;
      steady_gaps       = 0;
      steady_held       = 0;
      memory_reset();
    end

    if (rd.cmd_valid && rd.cmd_ready) memory_command();
    if (rd.r_valid && rd.r_ready) begin
      if (beats[0].burst_end) agent_open--;
      void'(beats.pop_front());
    end
    if (Paced) begin
      if (rd.cmd_valid && !rd.cmd_ready) queue_full_clocks++;
      if (agent_open >= AgentOpen) open_limit_clocks++;
      agent_issue();
    end

    if (checking) begin
      // Past the first block row the parser owes a block every four clocks
      if (dblk.valid && !dblk.ready && blocks_seen >= FRAME_W / 8) steady_held++;
      if (dblk.valid && dblk.ready && blocks_seen >= FRAME_W / 8
          && cycle - last_block_cycle > 4) begin
        steady_lost += cycle - last_block_cycle - 4;
        steady_gaps++;
        if (STEADY && steady_gaps <= 12) begin
          $display("INFO sch_dec_parse_tb: gap of %0d clocks before block %0d, slice %0d n %0d",
                   cycle - last_block_cycle, blocks_seen, dblk.tag.slice, dblk.tag.n);
        end
      end
      if (dblk.valid && dblk.ready) begin
        if (blocks_seen == 0) first_block_cycle = cycle;
        if (blocks_seen + 1 == expected.size() && agent_commands.size() >= AgentQueue) begin
          ends_full++;
        end
        last_block_cycle = cycle;
        check_block();
        blocks_seen++;
      end
      if (rec.valid) begin
        check_rec();
        recs_seen++;
      end
      if (ctl.parse_overrun === 1'b1) overruns_seen++;
      if (ctl.bp_unsupported === 1'b1) bp_seen++;
      if (axis.tvalid && axis.tready) begin
        if (beats_seen == FRAME_W / 4) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
        check_beat();
        beats_seen++;
        if (beats_seen == FrameBeats) begin
          frame_close();
          checking = 1'b0;
        end
      end
    end
    if (ctl.dec_frame_done === 1'b1) begin
      decoder_busy = 1'b0;
      frames_done++;
      frame_end_cycle = cycle;
      release_cycle   = cycle + 32;
      if (rd.cmd_valid && rd.cmd_type == RdRowEnd) row_ends_held++;
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned seed;
  int unsigned ready_percent;
  int unsigned data_percent;
  int unsigned out_percent;
  int unsigned reset_at;
  bit          reset_done;
  int unsigned reset_left;

  task automatic new_phase();
    if (THROUGHPUT) begin
      ready_percent = 100;
      data_percent  = 100 - DATA_GAP;
      out_percent   = 100;
      return;
    end
    case ($urandom_range(
        3
    ))
      0: begin
        ready_percent = 100;
        data_percent  = 100;
        out_percent   = 100;
      end
      1: begin
        ready_percent = 50;
        data_percent  = 60;
        out_percent   = 90;
      end
      2: begin
        ready_percent = 90;
        data_percent  = 90;
        out_percent   = 30;
      end
      default: begin
        ready_percent = 70;
        data_percent  = 80;
        out_percent   = 70;
      end
    endcase
  endtask

  // Runs on the falling edge. Data is held while valid waits for ready.
  task automatic drive(input logic r_taken);
    if (!rst_n) begin
      allow               = 1'b0;
      ctl.dec_start_allow = 1'b0;
      rd.cmd_ready        = 1'b0;
      rd.r_valid          = 1'b0;
      axis.tready         = 1'b0;
      return;
    end
    allow = !decoder_busy && frames_started < FRAMES + (MID_RESET ? 1 : 0) + (Paced ? 1 : 0);
    ctl.dec_start_allow = allow;
    rd.cmd_ready = Paced ?
        agent_commands.size() < AgentQueue : ($urandom_range(99) < ready_percent);

    // last row end held
    if (ROW_END_HOLD && rd.cmd_valid && rd.cmd_type == RdRowEnd && int'(rd.cmd_row) == Sr - 1
        && (decoder_busy || cycle < release_cycle)) begin
      rd.cmd_ready = 1'b0;
    end

    if (Paced) pace_step();
    if (!rd.r_valid || r_taken) begin
      bit offer;
      rd.r_valid = 1'b0;
      offer = beats.size() != 0 && beats[0].due <= cycle;
      if (offer && Paced) offer = pace_on;
      else if (offer) offer = $urandom_range(99) < data_percent;
      if (offer) begin
        rd.r_valid = 1'b1;
        rd.r_data  = beats[0].data;
        rd.r_last  = beats[0].last;
        rd.r_tag   = beats[0].tag;
      end
    end
    axis.tready = ($urandom_range(99) < out_percent);
  endtask

  initial begin
    logic r_taken;

    trace = $test$plusargs("trace");
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("START sch_dec_parse_tb: %0dx%0d slices %0dx%0d depth %0d bpp %0d seed %0d", FRAME_W,
             FRAME_H, SLICE_W, SLICE_H, N, BPP, seed);

    if (STEADY && !THROUGHPUT) $fatal(1, "STEADY times the full-rate stimulus of THROUGHPUT");
    if (HEAVY && (MODEL || CORRUPT)) $fatal(1, "HEAVY shapes the reference coder's frames");
    if (EDGES && !MODEL) $fatal(1, "EDGES selects an image of the model");
    if (Paced && (PACE_OFF < 1 || THROUGHPUT || MID_RESET || ROW_END_HOLD)) begin
      $fatal(1, "PACE_ON needs PACE_OFF and takes no THROUGHPUT, MID_RESET or ROW_END_HOLD");
    end
    mem       = new[Spr * Sr * SliceBytes];
    encoded   = new[Spr * Sr];
    next_beat = new[Spr * Sr];
    if (WAVE || EDGES) reset_table();
    else random_table();
    for (int s = 0; s < Spr * Sr; s++) begin
      if (CORRUPT) begin
        int ones;
        ones = $urandom_range(99);
        for (int i = 0; i < SliceBytes; i++) begin
          mem[s*SliceBytes+i] = $urandom_range(99) < ones ? 8'hff : 8'($urandom());
        end
      end else if (!MODEL) begin
        encode_slice(s, (slice_width(s % Spr) / 8) * Segments);
      end
    end
    model_frame();
    build_expected();
    $display("INFO sch_dec_parse_tb: %0d slices per row, %0d rows, %0d overrun steps per frame",
             Spr, Sr, frame_overruns);
    $display("INFO sch_dec_parse_tb: %0d blocks per frame with a level above %0d bits",
             wide_blocks, ValW);
    wide_total += wide_blocks;
    $display(
        "INFO sch_dec_parse_tb: most slots drawn by a block %0d, by steps 0 to 2 of a segment %0d",
        draw_block, draw_start);
    if (draw_start < REQUIRE_DRAW) begin
      fail(
          $sformatf(
          "steps 0 to 2 of a segment drew at most %0d slots, %0d required", draw_start, REQUIRE_DRAW
          ));
    end
    $display(
        "INFO sch_dec_parse_tb: %0d blocks off QP_INIT, %0d QP table reads clamped, %0d groups with a carried k, %0d DPCM blocks",
        qp_moved, qp_clamped, k_carried, dpcm_blocks);
    if (MODEL) begin
      $display(
          "INFO sch_dec_parse_tb: model blocks %0d: transform %0d, DPCM %0d, block prediction %0d, midpoint %0d, flat or two-color %0d",
          model_blocks, model_modes[ModeXform], model_modes[ModeDpcm], model_modes[ModeBp],
          model_modes[ModeMid], model_modes[ModeTwo]);
      if (model_blocks != expected.size()) fail("the model did not report every block");
      for (int mode = 0; mode < 5; mode++) begin
        // the smooth wave needs no mode of its own
        if (model_modes[mode] == 0 && !WAVE && !EDGES && (mode != ModeBp || SCH_HAS_BP)) begin
          fail($sformatf("the model frame holds no block of mode %0d", mode));
        end
      end
    end
    if (ALL_DPCM && dpcm_blocks != expected.size()) begin
      fail($sformatf("only %0d of %0d blocks are DPCM", dpcm_blocks, expected.size()));
    end
    if (RATE_COVER && (qp_moved == 0 || qp_clamped == 0 || k_carried == 0)) begin
      fail("the frame does not move the QP, clamp a table value and carry a k");
    end

    rst_n               = 1'b0;
    ctl.dec_start_allow = 1'b0;
    rd.cmd_ready        = 1'b0;
    rd.r_valid          = 1'b0;
    rd.r_data           = '0;
    rd.r_last           = 1'b0;
    rd.r_tag            = '0;
    axis.tready         = 1'b0;
    decoder_busy        = 1'b0;
    checking            = 1'b0;
    allow               = 1'b0;
    reset_done          = 1'b0;
    reset_left          = 0;
    reset_at            = $urandom_range(FrameBlocks / 2 + 1, FrameBlocks / 8 + 1);
    new_phase();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    drive(1'b0);

    pace_on   = 1'b0;
    pace_left = 0;
    while (frames_checked < FRAMES || (Paced && frames_started <= FRAMES)) begin
      @(posedge clk);
      r_taken = rd.r_valid && rd.r_ready;
      sample ();
      if (cycle % 500 == 0) new_phase();
      @(negedge clk);
      if (reset_left != 0) begin
        reset_left--;
        if (reset_left == 0) rst_n = 1'b1;
      end else if (MID_RESET && !reset_done && frames_started == 1 && blocks_seen == reset_at) begin
        $display("INFO sch_dec_parse_tb: reset at block %0d of frame 1", blocks_seen);
        rst_n      = 1'b0;
        reset_left = 3;
        reset_done = 1'b1;
      end
      drive(r_taken);
    end

    if (MID_RESET && !reset_done) fail("the reset in mid-frame did not happen");
    if (CORRUPT && overruns_total == 0) fail("corrupted data raised no overrun");
    if (MODEL && model_checked < blocks_total) begin
      fail($sformatf("%0d blocks checked against the model of %0d", model_checked, blocks_total));
    end
    if (wide_total < REQUIRE_WIDE) begin
      fail($sformatf(
           "%0d blocks with a level above %0d bits, %0d required", wide_total, ValW, REQUIRE_WIDE));
    end
    if (TWO_ROWS && rows_seen_open != 2) fail("never read ahead into a second row");
    if (SPARSE && slices_cut == 0) fail("no slice was left unread at its end");
    if (ROW_END_HOLD && row_ends_held == 0) fail("no row end was still waiting at a frame done");
    if (Paced) begin
      $display("INFO sch_dec_parse_tb: frame %0d started, %0d clocks after frame %0d ended",
               frames_started, frame_start_cycle - frame_end_cycle, frames_checked);
      $display(
          "INFO sch_dec_parse_tb: %0d clocks with a command held back, %0d with %0d bursts open",
          queue_full_clocks, open_limit_clocks, AgentOpen);
      $display(
          "INFO sch_dec_parse_tb: %0d frames ended their last block with the agent's queue full",
          ends_full);
      if (ends_full < REQUIRE_FULL) begin
        fail($sformatf(
             "%0d frames ended their last block with the agent's queue full, %0d required",
             ends_full,
             REQUIRE_FULL
             ));
      end
    end
    if (errors == 0) begin
      $display(
          "PASS sch_dec_parse_tb: %0d frames, %0d blocks, %0d reads, %0d overrun steps, %0d slices cut",
          frames_checked, blocks_total, commands, overruns_total, slices_cut);
    end else begin
      $display("FAIL sch_dec_parse_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
