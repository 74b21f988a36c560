// =============================================================================
// sch_fm_agent_tb.sv : memory agent testbench with an AXI memory model
// =============================================================================

module sch_fm_agent_tb #(
    parameter int MODE   = 0,
    parameter int FRAMES = 400
);

  import sch_pkg::*;

  localparam int MODE_RANDOM = 0;
  localparam int MODE_DIRECTED = 1;
  localparam int OUTSTANDING = 8;
  localparam int ERROR_LIMIT = 10;
  localparam int CYCLE_LIMIT = 2000 * FRAMES + 100000;
  localparam int RESET_ODDS = 4000;
  localparam int PHASE_CYCLES = 500;
  localparam int DONE_LATENCY = 12;
  localparam int WAIT_HISTORY = 8;

  logic clk;
  logic rst_n;

  sch_wr_if wr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_rd_if rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if enc_cfg ();
  sch_cfg_if dec_cfg ();
  sch_ctl_if ctl ();

  sch_fm_agent u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr     (wr),
      .rd     (rd),
      .axi    (axi),
      .enc_cfg(enc_cfg),
      .dec_cfg(dec_cfg),
      .ctl    (ctl)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Geometry
  // ===========================================================================

  logic [27:0] base_beats;
  int          slice_beats;
  int          slices_per_row;
  int          slice_rows;

  always_comb begin
    enc_cfg.fmt             = '0;
    enc_cfg.fmt.fm_base     = {base_beats, 4'b0000};
    enc_cfg.fmt.slice_beats = BeatOffW'(slice_beats);
    enc_cfg.win             = '0;
    enc_cfg.qpt             = '0;
    enc_cfg.lambda          = '0;
    dec_cfg.fmt             = enc_cfg.fmt;
    dec_cfg.win             = '0;
    dec_cfg.qpt             = '0;
    dec_cfg.lambda          = '0;
  end

  function automatic logic [27:0] beat_address(input int slice, input int beat);
    return base_beats + 28'(slice) * 28'(slice_beats) + 28'(beat);
  endfunction

  // ===========================================================================
  // Model types and queues
  // ===========================================================================

  typedef struct {
    sch_wr_cmd_e kind;
    int          slice;
    int          row;
    int          beat;
    int          len;
  } wr_cmd_t;

  typedef struct {
    sch_rd_cmd_e kind;
    int          slice;
    int          row;
    int          beat;
    int          len;
    int          tag;
  } rd_cmd_t;

  typedef struct {
    logic [MemDataW-1:0] data;
    logic [MemStrbW-1:0] strb;
    logic                last;
  } beat_t;

  typedef struct {
    logic [27:0] addr;
    int          len;
    int          row;
    int          frame;
    int          pass;
    bit          zero;
    bit          cmd_last;
    int          tag;
    longint      cycle;
  } burst_t;

  typedef struct {
    logic [MemDataW-1:0] data;
    int                  tag;
    bit                  last;
  } out_t;

  wr_cmd_t           wr_cmd_q               [$];
  beat_t             w_drive_q              [$];
  beat_t             cmd_beat_q             [$];
  rd_cmd_t           rd_cmd_q               [$];
  burst_t            exp_aw_q               [$];
  beat_t             exp_w_q                [$];
  burst_t            exp_ar_q               [$];
  out_t              exp_out_q              [$];
  burst_t            slave_w_q              [$];
  burst_t            b_q                    [$];
  burst_t            r_q                    [$];

  // ===========================================================================
  // Knobs and counters
  // ===========================================================================

  int unsigned       seed;
  longint            cycle = 0;
  int unsigned       errors = 0;

  int                aw_ready_pct = 100;
  int                w_ready_pct = 100;
  int                ar_ready_pct = 100;
  int                b_start_pct = 100;
  int                r_beat_pct = 100;
  int                out_ready_pct = 100;
  int                cmd_valid_pct = 100;
  int                w_valid_pct = 100;
  int                b_latency_min = 1;
  int                b_latency_max = 1;
  int                r_latency_min = 1;
  int                r_latency_max = 1;
  int                error_pct = 0;
  int                defer_pct = 50;
  int                ahead_pct = 50;
  bit                random_strobes = 1'b0;

  int                writes_open = 0;
  int                reads_open = 0;
  int                max_writes_open = 0;
  int                max_reads_open = 0;
  int                split_bursts = 0;
  int                resets = 0;
  logic        [5:0] slot_charges = '0;
  int                slot_checks = 0;
  int                first_offers = 0;
  int                wr_errors_sent = 0;
  int                rd_errors_sent = 0;
  int                wr_error_pulses = 0;
  int                rd_error_pulses = 0;
  int                dec_wait_cycles = 0;
  int                frames_done = 0;
  int                enc_frames_started = 0;
  int                write_waits = 0;
  int                aw_count = 0;
  int                ar_count = 0;
  int                out_beats = 0;

  function automatic bit chance(input int percent);
    return int'($urandom() % 100) < percent;
  endfunction

  function automatic int pick(input int low, input int high);
    return low + int'($urandom() % (high - low + 1));
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_fm_agent_tb: cycle %0d: %s", cycle, message);
    $error("%s", message);
    if (errors >= ERROR_LIMIT) begin
      $fatal(1, "too many errors");
    end
  endtask

  // ===========================================================================
  // Model state
  // ===========================================================================

  int           write_bursts_expected = 0;
  int           write_bursts_done = 0;
  int           read_commands_open = 0;
  int           next_tag = 0;
  int           reset_left = 3;
  bit           first_cycle = 1'b0;
  bit           b_offered = 1'b0;
  bit           r_offered = 1'b0;
  int           r_index = 0;
  int           w_index = 0;
  bit           wr_cmd_taken = 1'b0;
  bit           w_taken = 1'b0;
  bit           rd_cmd_taken = 1'b0;
  bit           reset_armed = 1'b0;
  bit           was_reset = 1'b1;
  bit           expect_wr_error = 1'b0;
  bit           expect_rd_error = 1'b0;
  bit           frame_end_pending = 1'b0;
  int           frame_end_needs = 0;
  longint       frame_end_cycle = 0;
  int           done_before = 0;
  longint       frame_ready_cycle = -1;
  bit           encoder_busy = 1'b0;
  bit           decoder_busy = 1'b0;

  // ===========================================================================
  // Memory
  // ===========================================================================

  // Bytes never written read as a pattern of their address. Each beat also
  // remembers which encoder frame wrote it last, and in which reset epoch.
  logic   [7:0] memory                    [logic [31:0]];
  longint       writer                    [logic [27:0]];
  int           epoch = 0;

  function automatic logic [7:0] memory_byte(input logic [31:0] address);
    if (memory.exists(address)) begin
      return memory[address];
    end
    return address[7:0] ^ address[15:8] ^ address[23:16] ^ address[31:24] ^ 8'h5A;
  endfunction

  function automatic logic [MemDataW-1:0] memory_beat(input logic [27:0] beat);
    logic [MemDataW-1:0] data;
    for (int lane = 0; lane < MemStrbW; lane++) begin
      data[8*lane+:8] = memory_byte({beat, 4'(lane)});
    end
    return data;
  endfunction

  // Frames written before the last reset count as one old image.
  function automatic longint writer_key(input logic [27:0] beat);
    longint key;
    if (!writer.exists(beat)) begin
      return -1;
    end
    key = writer[beat];
    return (key >> 32) == longint'(epoch) ? key & 64'hFFFF_FFFF : -1;
  endfunction

  // ===========================================================================
  // Row bookkeeping
  // ===========================================================================

  // Per slice row: bursts expected from accepted commands, bursts done, the
  // row end seen at the command port, and the first and last AXI events.
  typedef struct {
    bit     claimed;
    bit     started;
    bit     ended;
    int     expected;
    int     done;
    longint first;
    longint last;
  } row_state_t;

  row_state_t enc_rows         [int];
  row_state_t dec_rows         [int];
  longint     pass_key         [int];
  int         pass_count = 0;
  int         dec_pass_of      [int];
  int         enc_frame_id = 0;
  bit         wait_history     [WAIT_HISTORY];

  function automatic bit row_active(input row_state_t state);
    return state.started && !(state.ended && state.done == state.expected);
  endfunction

  function automatic bit row_claimed(input row_state_t state);
    return state.claimed && !(state.ended && state.done == state.expected);
  endfunction

  function automatic int enc_rows_claimed();
    int count = 0;
    foreach (enc_rows[row]) begin
      if (row_claimed(enc_rows[row])) begin
        count++;
      end
    end
    return count;
  endfunction

  // ===========================================================================
  // Command expansion
  // ===========================================================================

  // Independent split of a command into bursts that stay inside 4 KB pages
  function automatic int split(input logic [27:0] address, input int len, output int first_len);
    int room;
    room = 256 - int'(address[7:0]);
    if (len + 1 > room) begin
      first_len = room - 1;
      return 2;
    end
    first_len = len;
    return 1;
  endfunction

  task automatic accept_wr(input wr_cmd_t command);
    logic   [27:0] address;
    int            first_len;
    int            bursts;
    burst_t        burst;
    beat_t         beat;

    if (command.kind == WrRowEnd) begin
      if (!enc_rows.exists(command.row) || !row_claimed(enc_rows[command.row])) begin
        fail($sformatf("test stimulus: row end of unopened row %0d", command.row));
      end
      enc_rows[command.row].ended = 1'b1;
      return;
    end
    if (command.kind == WrFrameEnd) begin
      frame_end_pending = 1'b1;
      frame_end_needs   = write_bursts_expected;
      frame_end_cycle   = cycle;
      return;
    end

    if (!enc_rows.exists(command.row) || !row_claimed(enc_rows[command.row])) begin
      enc_rows[command.row] = '{
          claimed: 1'b1,
          started: 1'b0,
          ended: 1'b0,
          expected: 0,
          done: 0,
          first: -1,
          last: -1
      };
    end
    address = beat_address(command.slice, command.beat);
    bursts  = split(address, command.len, first_len);
    if (bursts == 2) begin
      split_bursts++;
    end
    for (int part = 0; part < bursts; part++) begin
      burst.addr     = part == 0 ? address : address + 28'(first_len + 1);
      burst.len      = part == 0 ? first_len : command.len - first_len - 1;
      burst.row      = command.row;
      burst.frame    = enc_frame_id;
      burst.pass     = 0;
      burst.zero     = command.kind == WrZero;
      burst.cmd_last = part == bursts - 1;
      burst.tag      = 0;
      burst.cycle    = cycle;
      exp_aw_q.push_back(burst);
      for (int index = 0; index <= burst.len; index++) begin
        if (burst.zero) begin
          beat.data = '0;
          beat.strb = '1;
        end else begin
          beat = cmd_beat_q.pop_front();
        end
        beat.last = index == burst.len;
        exp_w_q.push_back(beat);
      end
    end
    enc_rows[command.row].expected += bursts;
    write_bursts_expected += bursts;
  endtask

  task automatic accept_rd(input rd_cmd_t command);
    logic   [27:0] address;
    int            first_len;
    int            bursts;
    burst_t        burst;

    if (command.kind == RdRowEnd) begin
      if (!dec_rows.exists(command.row) || !row_claimed(dec_rows[command.row])) begin
        fail($sformatf("test stimulus: read row end of unopened row %0d", command.row));
      end
      dec_rows[command.row].ended = 1'b1;
      return;
    end

    if (!dec_rows.exists(command.row) || !row_claimed(dec_rows[command.row])) begin
      dec_rows[command.row] = '{
          claimed: 1'b1,
          started: 1'b0,
          ended: 1'b0,
          expected: 0,
          done: 0,
          first: -1,
          last: -1
      };
      pass_count++;
      dec_pass_of[command.row] = pass_count;
    end
    address = beat_address(command.slice, command.beat);
    bursts  = split(address, command.len, first_len);
    if (bursts == 2) begin
      split_bursts++;
    end
    for (int part = 0; part < bursts; part++) begin
      burst.addr     = part == 0 ? address : address + 28'(first_len + 1);
      burst.len      = part == 0 ? first_len : command.len - first_len - 1;
      burst.row      = command.row;
      burst.frame    = 0;
      burst.pass     = dec_pass_of[command.row];
      burst.zero     = 1'b0;
      burst.cmd_last = part == bursts - 1;
      burst.tag      = command.tag;
      burst.cycle    = cycle;
      exp_ar_q.push_back(burst);
    end
    dec_rows[command.row].expected += bursts;
    read_commands_open++;
  endtask

  // ===========================================================================
  // Frame generators
  // ===========================================================================


  task automatic push_write(input sch_wr_cmd_e kind, input int slice, input int row, input int beat,
                            input int len);
    beat_t data_beat;
    wr_cmd_q.push_back('{kind: kind, slice: slice, row: row, beat: beat, len: len});
    if (kind == WrData) begin
      for (int index = 0; index <= len; index++) begin
        data_beat.data = {$urandom(), $urandom(), $urandom(), $urandom()};
        data_beat.strb = random_strobes ? 16'($urandom()) : '1;
        data_beat.last = index == len;
        w_drive_q.push_back(data_beat);
        cmd_beat_q.push_back(data_beat);
      end
    end
  endtask

  // Chunks of one row, interleaved across the slices of the row
  task automatic row_chunks(input int row, input int low_beat[], input int high_beat[],
                            ref wr_cmd_t chunks[$], input sch_wr_cmd_e kind);
    int position[];
    bit busy;
    position = new[slices_per_row];
    foreach (position[column]) begin
      position[column] = low_beat[column];
    end
    chunks.delete();
    do begin
      busy = 1'b0;
      for (int column = 0; column < slices_per_row; column++) begin
        if (position[column] < high_beat[column]) begin
          int len;
          len = pick(0, 15);
          if (position[column] + len >= high_beat[column]) begin
            len = high_beat[column] - position[column] - 1;
          end
          chunks.push_back('{kind: kind, slice: row * slices_per_row + column, row: row,
                           beat: position[column], len: len});
          position[column] += len + 1;
          busy = 1'b1;
        end
      end
    end while (busy);
  endtask

  task automatic emit_writes(ref wr_cmd_t chunks[$], input int from, input int to);
    for (int index = from; index < to; index++) begin
      push_write(chunks[index].kind, chunks[index].slice, chunks[index].row, chunks[index].beat,
                 chunks[index].len);
    end
  endtask

  // A full frame. The zero fill and the row end of a row often follow the
  // first writes of the next row, as the multiplexer issues them.
  task automatic generate_encoder_frame();
    wr_cmd_t data_now [ $];
    wr_cmd_t zero_now [ $];
    wr_cmd_t zero_held[ $];
    int      low_beat [];
    int      high_beat[];
    int      data_end [];
    bit      held;
    int      split_at;

    low_beat  = new[slices_per_row];
    high_beat = new[slices_per_row];
    data_end  = new[slices_per_row];
    held      = 1'b0;
    enc_frames_started++;
    for (int row = 0; row < slice_rows; row++) begin
      foreach (data_end[column]) begin
        data_end[column]  = pick(1, slice_beats);
        low_beat[column]  = 0;
        high_beat[column] = data_end[column];
      end
      row_chunks(row, low_beat, high_beat, data_now, WrData);
      foreach (data_end[column]) begin
        low_beat[column]  = data_end[column];
        high_beat[column] = slice_beats;
      end
      row_chunks(row, low_beat, high_beat, zero_now, WrZero);
      if (held) begin
        split_at = pick(1, data_now.size());
        emit_writes(data_now, 0, split_at);
        emit_writes(zero_held, 0, zero_held.size());
        push_write(WrRowEnd, 0, row - 1, 0, 0);
        emit_writes(data_now, split_at, data_now.size());
      end else begin
        emit_writes(data_now, 0, data_now.size());
      end
      if (row < slice_rows - 1 && chance(defer_pct)) begin
        zero_held = zero_now;
        held = 1'b1;
      end else begin
        emit_writes(zero_now, 0, zero_now.size());
        push_write(WrRowEnd, 0, row, 0, 0);
        held = 1'b0;
      end
    end
    push_write(WrFrameEnd, 0, 0, 0, 0);
  endtask

  task automatic push_reads(ref wr_cmd_t chunks[$], input int from, input int to);
    for (int index = from; index < to; index++) begin
      rd_cmd_q.push_back('{kind: RdData, slice: chunks[index].slice, row: chunks[index].row,
                         beat: chunks[index].beat, len: chunks[index].len, tag: next_tag});
      next_tag = (next_tag + 1) % (1 << RdTagW);
    end
  endtask

  // A decoder frame reads part of every slice and often starts on the next
  // row before its last reads of the current row.
  task automatic generate_decoder_frame();
    wr_cmd_t reads    [ $];
    wr_cmd_t carry    [ $];
    int      low_beat [];
    int      high_beat[];
    int      head;
    int      keep;

    low_beat  = new[slices_per_row];
    high_beat = new[slices_per_row];
    carry.delete();
    for (int row = 0; row < slice_rows; row++) begin
      foreach (low_beat[column]) begin
        low_beat[column]  = 0;
        high_beat[column] = pick(1, slice_beats);
      end
      row_chunks(row, low_beat, high_beat, reads, WrData);
      head = 0;
      if (carry.size() != 0) begin
        head = pick(1, reads.size());
        push_reads(reads, 0, head);
        push_reads(carry, 0, carry.size());
        rd_cmd_q.push_back('{kind: RdRowEnd, slice: 0, row: row - 1, beat: 0, len: 0, tag: 0
                           });
        carry.delete();
      end
      // at least one read of the row goes ahead of the next row's first read
      if (row < slice_rows - 1 && reads.size() > (head == 0 ? head + 1 : head) && chance(
              ahead_pct
          )) begin
        keep = pick(1, reads.size() - (head == 0 ? head + 1 : head));
        push_reads(reads, head, reads.size() - keep);
        for (int index = reads.size() - keep; index < reads.size(); index++) begin
          carry.push_back(reads[index]);
        end
      end else begin
        push_reads(reads, head, reads.size());
        rd_cmd_q.push_back('{kind: RdRowEnd, slice: 0, row: row, beat: 0, len: 0, tag: 0});
      end
    end
  endtask

  // ===========================================================================
  // Drivers, on the falling edge
  // ===========================================================================


  task automatic drive();
    first_cycle = 1'b0;
    if (reset_left != 0) begin
      reset_left--;
      rst_n = 1'b0;
      if (reset_left == 0) begin
        rst_n       = 1'b1;
        first_cycle = 1'b1;
      end
    end else if (MODE == MODE_RANDOM && reset_armed && $urandom() % RESET_ODDS == 0) begin
      reset_left = pick(1, 3);
      rst_n      = 1'b0;
    end

    // unit side commands and data
    if (!wr.cmd_valid || wr_cmd_taken) begin
      wr.cmd_valid = 1'b0;
      if (wr_cmd_q.size() != 0 && (first_cycle || chance(cmd_valid_pct))) begin
        wr.cmd_valid = 1'b1;
        wr.cmd_type  = wr_cmd_q[0].kind;
        wr.cmd_slice = SliceIdxW'(wr_cmd_q[0].slice);
        wr.cmd_row   = SliceRowW'(wr_cmd_q[0].row);
        wr.cmd_beat  = BeatOffW'(wr_cmd_q[0].beat);
        wr.cmd_len   = BurstLenW'(wr_cmd_q[0].len);
      end
    end
    if (!wr.w_valid || w_taken) begin
      wr.w_valid = 1'b0;
      if (w_drive_q.size() != 0 && chance(w_valid_pct)) begin
        wr.w_valid = 1'b1;
        wr.w_data  = w_drive_q[0].data;
        wr.w_strb  = w_drive_q[0].strb;
        wr.w_last  = w_drive_q[0].last;
      end
    end
    if (!rd.cmd_valid || rd_cmd_taken) begin
      rd.cmd_valid = 1'b0;
      if (rd_cmd_q.size() != 0 && (first_cycle || chance(cmd_valid_pct))) begin
        rd.cmd_valid = 1'b1;
        rd.cmd_type  = rd_cmd_q[0].kind;
        rd.cmd_slice = SliceIdxW'(rd_cmd_q[0].slice);
        rd.cmd_row   = SliceRowW'(rd_cmd_q[0].row);
        rd.cmd_beat  = BeatOffW'(rd_cmd_q[0].beat);
        rd.cmd_len   = BurstLenW'(rd_cmd_q[0].len);
        rd.cmd_tag   = RdTagW'(rd_cmd_q[0].tag);
      end
    end
    if (first_cycle && (wr.cmd_valid || rd.cmd_valid)) begin
      first_offers++;
    end
    rd.r_ready  = chance(out_ready_pct);

    // memory side
    axi.awready = chance(aw_ready_pct);
    axi.wready  = chance(w_ready_pct);
    axi.arready = chance(ar_ready_pct);
    axi.bid     = '0;
    axi.rid     = 4'd1;

    if (!b_offered) begin
      axi.bvalid = 1'b0;
      if (b_q.size() != 0 && b_q[0].cycle <= cycle && chance(b_start_pct)) begin
        b_offered  = 1'b1;
        axi.bvalid = 1'b1;
        axi.bresp  = chance(error_pct) ? (chance(50) ? 2'b10 : 2'b11) : 2'b00;
      end
    end

    if (!r_offered) begin
      axi.rvalid = 1'b0;
      if (r_q.size() != 0 && r_q[0].cycle <= cycle && chance(r_beat_pct)) begin
        r_offered  = 1'b1;
        axi.rvalid = 1'b1;
        axi.rdata  = memory_beat(r_q[0].addr + 28'(r_index));
        axi.rresp  = chance(error_pct) ? (chance(50) ? 2'b10 : 2'b11) : 2'b00;
        axi.rlast  = r_index == r_q[0].len;
      end
    end
  endtask

  // ===========================================================================
  // Model, just before the rising edge
  // ===========================================================================


  task automatic clear_model();
    wr_cmd_q.delete();
    w_drive_q.delete();
    cmd_beat_q.delete();
    rd_cmd_q.delete();
    exp_aw_q.delete();
    exp_w_q.delete();
    exp_ar_q.delete();
    exp_out_q.delete();
    slave_w_q.delete();
    b_q.delete();
    r_q.delete();
    enc_rows.delete();
    dec_rows.delete();
    writes_open           = 0;
    reads_open            = 0;
    slot_charges          = 6'd0;
    b_offered             = 1'b0;
    r_offered             = 1'b0;
    r_index               = 0;
    w_index               = 0;
    frame_end_pending     = 1'b0;
    frame_ready_cycle     = -1;
    write_bursts_expected = 0;
    write_bursts_done     = 0;
    read_commands_open    = 0;
    done_before           = 0;
    expect_wr_error       = 1'b0;
    expect_rd_error       = 1'b0;
    encoder_busy          = 1'b0;
    decoder_busy          = 1'b0;
    wr.cmd_valid          = 1'b0;
    wr.w_valid            = 1'b0;
    rd.cmd_valid          = 1'b0;
    axi.bvalid            = 1'b0;
    axi.rvalid            = 1'b0;
  endtask

  task automatic check_outputs_in_reset();
    if (axi.awvalid !== 1'b0 || axi.wvalid !== 1'b0 || axi.arvalid !== 1'b0
        || axi.bready !== 1'b0 || axi.rready !== 1'b0 || wr.cmd_ready !== 1'b0
        || wr.w_ready !== 1'b0 || rd.cmd_ready !== 1'b0 || rd.r_valid !== 1'b0) begin
      fail("a valid or ready output is high in reset");
    end
  endtask

  task automatic sample ();
    burst_t burst;
    beat_t  beat;
    out_t   out;
    bit     claimed;

    cycle++;
    wr_cmd_taken = 1'b0;
    w_taken      = 1'b0;
    rd_cmd_taken = 1'b0;

    if (!rst_n) begin
      if (!was_reset) begin
        resets++;
        epoch++;
      end
      if (was_reset) begin
        check_outputs_in_reset();
      end
      was_reset = 1'b1;
      clear_model();
      return;
    end

    // events registered by the agent
    if (!was_reset) begin
      if (ctl.axi_wr_err !== expect_wr_error) begin
        fail($sformatf("axi_wr_err %b, expected %b", ctl.axi_wr_err, expect_wr_error));
      end
      if (ctl.axi_rd_err !== expect_rd_error) begin
        fail($sformatf("axi_rd_err %b, expected %b", ctl.axi_rd_err, expect_rd_error));
      end
      // a response cut by reset in the next clock never shows, so only those
      // that reach this check count
      wr_errors_sent += int'(expect_wr_error);
      rd_errors_sent += int'(expect_rd_error);
      wr_error_pulses += int'(ctl.axi_wr_err === 1'b1);
      rd_error_pulses += int'(ctl.axi_rd_err === 1'b1);
      check_frame_done();
      check_dec_wait();
    end
    was_reset = 1'b0;
    expect_wr_error = 1'b0;
    expect_rd_error = 1'b0;

    // command port
    if (wr.cmd_valid && wr.cmd_ready) begin
      wr_cmd_taken = 1'b1;
      if (wr.cmd_type == WrData || wr.cmd_type == WrZero) slot_charges += 6'd2;
      accept_wr(wr_cmd_q.pop_front());
    end
    if (wr.w_valid && wr.w_ready) begin
      w_taken = 1'b1;
      void'(w_drive_q.pop_front());
    end
    if (rd.cmd_valid && rd.cmd_ready) begin
      rd_cmd_taken = 1'b1;
      accept_rd(rd_cmd_q.pop_front());
    end

    // read data to the unit
    if (rd.r_valid && rd.r_ready) begin
      out_beats++;
      if (exp_out_q.size() == 0) begin
        fail("read data to the unit with none expected");
      end else begin
        out = exp_out_q.pop_front();
        if (rd.r_data !== out.data || rd.r_tag !== RdTagW'(out.tag) || rd.r_last !== out.last) begin
          fail($sformatf(
               "read beat tag %0d last %b data %h, expected tag %0d last %b data %h",
               rd.r_tag,
               rd.r_last,
               rd.r_data,
               out.tag,
               out.last,
               out.data
               ));
        end
        if (out.last) begin
          read_commands_open--;
        end
      end
    end

    // write address
    if (axi.awvalid && axi.awready) begin
      aw_count++;
      if (exp_aw_q.size() == 0) begin
        fail($sformatf("unexpected write burst at %h", axi.awaddr));
      end else begin
        burst = exp_aw_q.pop_front();
        if (axi.awaddr !== {burst.addr, 4'b0000} || axi.awlen !== 8'(burst.len)
            || axi.awid !== 4'd0 || axi.awsize !== 3'd4 || axi.awburst !== 2'b01) begin
          fail($sformatf(
               "write burst %h len %0d id %0d, expected %h len %0d",
               axi.awaddr,
               axi.awlen,
               axi.awid,
               {
                 burst.addr, 4'b0000
               },
               burst.len
               ));
        end
        if (dec_rows.exists(burst.row) && row_active(dec_rows[burst.row])) begin
          fail($sformatf("write to row %0d while the decoder reads it", burst.row));
        end
        if (!enc_rows[burst.row].started) begin
          enc_rows[burst.row].started = 1'b1;
          enc_rows[burst.row].first   = cycle;
        end
        burst.cycle = cycle;
        slave_w_q.push_back(burst);
        writes_open++;
        if (writes_open > OUTSTANDING) begin
          fail($sformatf("%0d write bursts outstanding", writes_open));
        end
        max_writes_open = writes_open > max_writes_open ? writes_open : max_writes_open;
      end
    end

    // write data
    if (axi.wvalid && axi.wready) begin
      if (slave_w_q.size() == 0 || slave_w_q[0].cycle >= cycle) begin
        fail("write data before its burst address was accepted");
      end else if (exp_w_q.size() == 0) begin
        fail("write beat with none expected");
      end else begin
        beat  = exp_w_q.pop_front();
        burst = slave_w_q[0];
        if (axi.wdata !== beat.data || axi.wstrb !== beat.strb || axi.wlast !== beat.last) begin
          fail($sformatf(
               "write beat %0d of %h: strb %h last %b data %h, expected strb %h last %b data %h",
               w_index,
               {
                 burst.addr, 4'b0000
               },
               axi.wstrb,
               axi.wlast,
               axi.wdata,
               beat.strb,
               beat.last,
               beat.data
               ));
        end
        for (int lane = 0; lane < MemStrbW; lane++) begin
          if (axi.wstrb[lane]) begin
            memory[{burst.addr+28'(w_index), 4'(lane)}] = axi.wdata[8*lane+:8];
          end
        end
        writer[burst.addr+28'(w_index)] = (longint'(epoch) << 32) | longint'(burst.frame);
        if (w_index == burst.len) begin
          w_index     = 0;
          burst.cycle = cycle + longint'(pick(b_latency_min, b_latency_max));
          b_q.push_back(burst);
          void'(slave_w_q.pop_front());
        end else begin
          w_index++;
        end
      end
    end

    // write response
    if (axi.bvalid && axi.bready) begin
      burst     = b_q.pop_front();
      b_offered = 1'b0;
      writes_open--;
      write_bursts_done++;
      enc_rows[burst.row].done++;
      enc_rows[burst.row].last = cycle;
      expect_wr_error = axi.bresp[1];
    end

    // read address
    if (axi.arvalid && axi.arready) begin
      ar_count++;
      if (exp_ar_q.size() == 0) begin
        fail($sformatf("unexpected read burst at %h", axi.araddr));
      end else begin
        burst = exp_ar_q.pop_front();
        if (axi.araddr !== {burst.addr, 4'b0000} || axi.arlen !== 8'(burst.len)
            || axi.arid !== 4'd1 || axi.arsize !== 3'd4 || axi.arburst !== 2'b01) begin
          fail($sformatf(
               "read burst %h len %0d id %0d, expected %h len %0d",
               axi.araddr,
               axi.arlen,
               axi.arid,
               {
                 burst.addr, 4'b0000
               },
               burst.len
               ));
        end
        if (enc_rows.exists(burst.row) && row_active(enc_rows[burst.row])) begin
          fail($sformatf("read of row %0d while the encoder writes it", burst.row));
        end
        if (!dec_rows[burst.row].started) begin
          dec_rows[burst.row].started = 1'b1;
          dec_rows[burst.row].first   = cycle;
        end
        burst.cycle = cycle + longint'(pick(r_latency_min, r_latency_max));
        r_q.push_back(burst);
        reads_open++;
        if (reads_open > OUTSTANDING) begin
          fail($sformatf("%0d read bursts outstanding", reads_open));
        end
        max_reads_open = reads_open > max_reads_open ? reads_open : max_reads_open;
      end
    end

    // read data from memory
    if (axi.rvalid && axi.rready) begin
      r_offered = 1'b0;
      burst     = r_q[0];
      out.data  = axi.rdata;
      out.tag   = burst.tag;
      out.last  = axi.rlast && burst.cmd_last;
      exp_out_q.push_back(out);
      check_pass(burst.pass, burst.addr + 28'(r_index));
      expect_rd_error = axi.rresp[1];
      if (axi.rlast) begin
        r_index = 0;
        void'(r_q.pop_front());
        reads_open--;
        dec_rows[burst.row].done++;
        dec_rows[burst.row].last = cycle;
      end else begin
        r_index++;
      end
    end

    // write waits seen from outside: a write command of an unclaimed row
    // offered while the decoder reads that row
    claimed = wr.cmd_valid && (wr.cmd_type == WrData || wr.cmd_type == WrZero) &&
        dec_rows.exists(int'(wr.cmd_row)) && row_active(dec_rows[int'(wr.cmd_row)]);
    write_waits += int'(claimed);

    for (int index = WAIT_HISTORY - 1; index > 0; index--) begin
      wait_history[index] = wait_history[index-1];
    end
    wait_history[0] = enc_rows_claimed() != 0;
  endtask

  // Every beat of one decoder pass over a row comes from one encoder frame.
  task automatic check_pass(input int pass, input logic [27:0] beat);
    longint key;
    key = writer_key(beat);
    if (!pass_key.exists(pass)) begin
      pass_key[pass] = key;
    end else if (pass_key[pass] != key) begin
      fail($sformatf("a row pass mixes frames %0d and %0d", pass_key[pass], key));
    end
  endtask

  // The frame end pulses once every burst before it has its response, and
  // not before.
  task automatic check_frame_done();
    bit allowed;
    // done_before counts the responses up to two samples back, which is the
    // earliest a response can show in the registered pulse.
    allowed = frame_end_pending && frame_end_cycle <= cycle - 2 && done_before >= frame_end_needs;
    if (ctl.enc_frame_done === 1'b1) begin
      if (!allowed) begin
        fail("enc_frame_done before the frame's writes were acknowledged");
      end
      frame_end_pending = 1'b0;
      frame_ready_cycle = -1;
      frames_done++;
      encoder_busy = 1'b0;
    end else if (allowed) begin
      if (frame_ready_cycle < 0) begin
        frame_ready_cycle = cycle;
      end else if (cycle - frame_ready_cycle > DONE_LATENCY) begin
        fail("enc_frame_done missing after the last write response");
        frame_ready_cycle = cycle;
      end
    end
    done_before = write_bursts_done;
  endtask

  task automatic check_dec_wait();
    bit recent;
    recent = 1'b0;
    foreach (wait_history[index]) begin
      recent |= wait_history[index];
    end
    if (ctl.dec_wait === 1'b1) begin
      dec_wait_cycles++;
      if (!recent) begin
        fail("dec_wait with no encoder row open");
      end
    end
  endtask

  // The model runs just after each falling edge, once the drivers have set
  // the inputs that the next rising edge samples.
  initial begin
    @(posedge clk);
    forever begin
      @(negedge clk);
      drive();
      #1;
      sample ();
    end
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  always @(posedge clk) begin
    if (cycle >= CYCLE_LIMIT) begin
      $display("FAIL sch_fm_agent_tb: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Sequences
  // ===========================================================================


  task automatic new_geometry(input bit cross_pages);
    slices_per_row = pick(1, 3);
    slice_rows     = pick(2, 4);
    slice_beats    = chance(20) ? pick(200, 300) : pick(3, 40);
    base_beats     = 28'($urandom());
    if (cross_pages) begin
      base_beats[7:0] = 8'(pick(240, 255));
    end
  endtask

  task automatic new_phase();
    aw_ready_pct  = pick(30, 100);
    w_ready_pct   = pick(30, 100);
    ar_ready_pct  = pick(30, 100);
    b_start_pct   = pick(30, 100);
    r_beat_pct    = pick(30, 100);
    out_ready_pct = chance(20) ? 100 : pick(20, 100);
    cmd_valid_pct = pick(40, 100);
    w_valid_pct   = pick(40, 100);
    b_latency_min = pick(1, 4);
    b_latency_max = b_latency_min + (chance(30) ? pick(20, 80) : pick(0, 8));
    r_latency_min = pick(1, 4);
    r_latency_max = r_latency_min + (chance(30) ? pick(20, 80) : pick(0, 8));
    error_pct     = chance(30) ? pick(1, 10) : 0;
  endtask

  task automatic all_ready();
    aw_ready_pct  = 100;
    w_ready_pct   = 100;
    ar_ready_pct  = 100;
    b_start_pct   = 100;
    r_beat_pct    = 100;
    out_ready_pct = 100;
    cmd_valid_pct = 100;
    w_valid_pct   = 100;
    b_latency_min = 1;
    b_latency_max = 1;
    r_latency_min = 1;
    r_latency_max = 1;
    error_pct     = 0;
  endtask

  function automatic bit quiet();
    return wr_cmd_q.size() == 0 && rd_cmd_q.size() == 0 && w_drive_q.size() == 0
        && exp_aw_q.size() == 0 && exp_ar_q.size() == 0 && slave_w_q.size() == 0
        && b_q.size() == 0 && r_q.size() == 0 && exp_out_q.size() == 0 && !frame_end_pending
        && !wr.cmd_valid && !rd.cmd_valid;
  endfunction

  // Once the agent is quiet every write slot charged has come back.
  task automatic wait_quiet();
    do begin
      @(posedge clk);
    end while (!quiet());
    repeat (4) @(posedge clk);
    if (rst_n && quiet()) begin
      slot_checks++;
      if (6'(wr.slot_limit - slot_charges) != 6'(OUTSTANDING)) begin
        fail($sformatf("slot limit %0d after %0d slots charged, quiet", wr.slot_limit, slot_charges
             ));
      end
    end
  endtask

  task automatic wait_until_row_started(input bit encoder, input int row);
    forever begin
      @(posedge clk);
      if (encoder && enc_rows.exists(row) && enc_rows[row].started) begin
        break;
      end
      if (!encoder && dec_rows.exists(row) && dec_rows[row].started) begin
        break;
      end
    end
  endtask

  // Whole rows of writes and reads for the directed cases
  task automatic write_row_data(input int row);
    for (int column = 0; column < slices_per_row; column++) begin
      for (int beat = 0; beat < slice_beats; beat += 8) begin
        push_write(WrData, row * slices_per_row + column, row, beat,
                   beat + 8 > slice_beats ? slice_beats - beat - 1 : 7);
      end
    end
  endtask

  task automatic write_row_zero(input int row);
    for (int column = 0; column < slices_per_row; column++) begin
      push_write(WrZero, row * slices_per_row + column, row, 0, 3);
    end
  endtask

  task automatic read_row(input int row, input int bursts_per_slice);
    for (int column = 0; column < slices_per_row; column++) begin
      for (int index = 0; index < bursts_per_slice; index++) begin
        rd_cmd_q.push_back('{kind: RdData, slice: row * slices_per_row + column, row: row,
                           beat: 4 * index, len: 3, tag: next_tag});
        next_tag = (next_tag + 1) % (1 << RdTagW);
      end
    end
  endtask

  task automatic read_row_end(input int row);
    rd_cmd_q.push_back('{kind: RdRowEnd, slice: 0, row: row, beat: 0, len: 0, tag: 0});
  endtask

  task automatic expect_order(input string what, input longint earlier, input longint later);
    if (earlier < 0 || later < 0 || earlier >= later) begin
      fail($sformatf("%s: cycle %0d is not before cycle %0d", what, earlier, later));
    end else begin
      $display("INFO sch_fm_agent_tb: %s: %0d before %0d", what, earlier, later);
    end
  endtask

  task automatic run_directed();
    int     waits_before;
    longint first_cycle_seen;
    int     count_before;

    all_ready();
    slices_per_row = 2;
    slice_rows     = 12;
    slice_beats    = 24;
    base_beats     = 28'h0ff_fff0;

    // the decoder is in a row before the encoder starts it: the write waits
    r_latency_min  = 60;
    r_latency_max  = 60;
    waits_before   = dec_wait_cycles;
    read_row(0, 2);
    read_row_end(0);
    wait_until_row_started(1'b0, 0);
    write_row_data(0);
    write_row_zero(0);
    push_write(WrRowEnd, 0, 0, 0, 0);
    wait_quiet();
    expect_order("decoder first, row 0 read done before its first write", dec_rows[0].last,
                 enc_rows[0].first);
    if (dec_wait_cycles != waits_before) begin
      fail("dec_wait while the decoder was first in the row");
    end

    // the encoder started the row first: the read waits
    all_ready();
    b_latency_min = 60;
    b_latency_max = 60;
    waits_before  = dec_wait_cycles;
    write_row_data(1);
    write_row_zero(1);
    push_write(WrRowEnd, 0, 1, 0, 0);
    wait_until_row_started(1'b1, 1);
    read_row(1, 2);
    read_row_end(1);
    wait_quiet();
    expect_order("encoder first, row 1 last response before its first read", enc_rows[1].last,
                 dec_rows[1].first);
    if (dec_wait_cycles == waits_before) begin
      fail("no dec_wait while a read waited for the encoder");
    end

    // the zero fill of a row arrives after the next row started
    all_ready();
    b_latency_min = 30;
    b_latency_max = 30;
    waits_before  = dec_wait_cycles;
    write_row_data(2);
    push_write(WrData, 3 * slices_per_row, 3, 0, 7);
    wait_until_row_started(1'b1, 3);
    read_row(2, 1);
    read_row_end(2);
    repeat (20) @(posedge clk);
    write_row_zero(2);
    push_write(WrRowEnd, 0, 2, 0, 0);
    write_row_data(3);
    write_row_zero(3);
    push_write(WrRowEnd, 0, 3, 0, 0);
    wait_quiet();
    expect_order("late zero fill, row 2 last response before its first read", enc_rows[2].last,
                 dec_rows[2].first);
    if (dec_wait_cycles == waits_before) begin
      fail("no dec_wait while a read waited for a late zero fill");
    end

    // a held write does not stop the decoder from moving on
    all_ready();
    r_latency_min = 40;
    r_latency_max = 40;
    read_row(4, 1);
    read_row_end(4);
    read_row(5, 1);
    read_row_end(5);
    wait_until_row_started(1'b0, 4);
    write_row_data(4);
    write_row_zero(4);
    push_write(WrRowEnd, 0, 4, 0, 0);
    wait_quiet();
    expect_order("held write, decoder reaches row 5 first", dec_rows[5].first, enc_rows[4].first);
    expect_order("held write, row 4 read done before its first write", dec_rows[4].last,
                 enc_rows[4].first);

    // a held read does not stop the encoder from completing its row
    all_ready();
    b_latency_min = 20;
    b_latency_max = 20;
    push_write(WrData, 6 * slices_per_row, 6, 0, 7);
    wait_until_row_started(1'b1, 6);
    read_row(6, 1);
    read_row_end(6);
    repeat (10) @(posedge clk);
    write_row_data(6);
    write_row_zero(6);
    push_write(WrRowEnd, 0, 6, 0, 0);
    write_row_data(7);
    write_row_zero(7);
    push_write(WrRowEnd, 0, 7, 0, 0);
    wait_quiet();
    expect_order("held read, row 6 complete before its first read", enc_rows[6].last,
                 dec_rows[6].first);
    expect_order("held read, encoder starts row 7 while the read waits", enc_rows[7].first,
                 dec_rows[6].first);

    // both directions at once in unrelated rows
    all_ready();
    aw_ready_pct  = 60;
    ar_ready_pct  = 60;
    b_latency_max = 10;
    r_latency_max = 10;
    write_row_data(8);
    write_row_zero(8);
    push_write(WrRowEnd, 0, 8, 0, 0);
    read_row(9, 3);
    read_row_end(9);
    read_row(10, 3);
    read_row_end(10);
    write_row_data(11);
    write_row_zero(11);
    push_write(WrRowEnd, 0, 11, 0, 0);
    push_write(WrFrameEnd, 0, 0, 0, 0);
    wait_quiet();

    // outstanding limits with slow responses
    all_ready();
    b_latency_min   = 100;
    b_latency_max   = 100;
    r_latency_min   = 100;
    r_latency_max   = 100;
    max_writes_open = 0;
    max_reads_open  = 0;
    for (int index = 0; index < 24; index++) begin
      push_write(WrZero, 0, 0, 0, 0);
      rd_cmd_q.push_back('{kind: RdData, slice: slices_per_row, row: 1, beat: 0, len: 0,
                         tag: index});
    end
    push_write(WrRowEnd, 0, 0, 0, 0);
    read_row_end(1);
    push_write(WrFrameEnd, 0, 0, 0, 0);
    wait_quiet();
    if (max_writes_open != OUTSTANDING || max_reads_open != OUTSTANDING) begin
      fail($sformatf(
           "outstanding bursts reached %0d writes and %0d reads, not %0d",
           max_writes_open,
           max_reads_open,
           OUTSTANDING
           ));
    end

    // one command per clock with a fast memory
    all_ready();
    count_before = aw_count;
    for (int index = 0; index < 128; index++) begin
      push_write(WrZero, 0, 0, index % slice_beats, 0);
    end
    push_write(WrRowEnd, 0, 0, 0, 0);
    while (aw_count == count_before) begin
      @(posedge clk);
    end
    first_cycle_seen = cycle;
    while (aw_count - count_before < 128) begin
      @(posedge clk);
    end
    if (cycle - first_cycle_seen > 128 + 16) begin
      fail($sformatf("128 single-beat writes took %0d clocks", cycle - first_cycle_seen));
    end else begin
      $display("INFO sch_fm_agent_tb: 128 single-beat writes in %0d clocks",
               cycle - first_cycle_seen);
    end
    wait_quiet();
    count_before = ar_count;
    read_row(1, 1);
    for (int index = 0; index < 128; index++) begin
      rd_cmd_q.push_back('{kind: RdData, slice: slices_per_row, row: 1,
                         beat: index % slice_beats, len: 0, tag: index % 32});
    end
    read_row_end(1);
    while (ar_count == count_before) begin
      @(posedge clk);
    end
    first_cycle_seen = cycle;
    while (ar_count - count_before < 128 + slices_per_row) begin
      @(posedge clk);
    end
    if (cycle - first_cycle_seen > 128 + 16) begin
      fail($sformatf("130 reads took %0d clocks", cycle - first_cycle_seen));
    end else begin
      $display("INFO sch_fm_agent_tb: %0d reads in %0d clocks", 128 + slices_per_row,
               cycle - first_cycle_seen);
    end
    wait_quiet();

    // error responses with pages crossed
    all_ready();
    error_pct  = 25;
    base_beats = 28'hfff_fffa;
    enc_frame_id++;
    generate_encoder_frame();
    generate_decoder_frame();
    wait_quiet();

    // reset in mid-traffic, then a clean frame
    new_phase();
    error_pct = 0;
    enc_frame_id++;
    generate_encoder_frame();
    generate_decoder_frame();
    repeat (60) @(posedge clk);
    reset_left = 2;
    repeat (6) @(posedge clk);
    all_ready();
    enc_frame_id++;
    generate_encoder_frame();
    generate_decoder_frame();
    wait_quiet();
  endtask

  task automatic run_random();
    int phase_left;
    phase_left  = 0;
    reset_armed = 1'b1;
    new_geometry(1'b1);
    while (frames_done < FRAMES) begin
      @(posedge clk);
      if (phase_left == 0) begin
        new_phase();
        phase_left = PHASE_CYCLES;
      end
      phase_left--;
      // frames made one clock before reset ends are offered in the first clock
      if (reset_left > 1 || (!rst_n && reset_left == 0)) begin
        continue;
      end
      if (!encoder_busy && wr_cmd_q.size() == 0) begin
        if (quiet() && chance(30)) begin
          new_geometry(chance(50));
        end
        encoder_busy = 1'b1;
        enc_frame_id++;
        generate_encoder_frame();
      end
      if (!decoder_busy || (rd_cmd_q.size() == 0 && read_commands_open == 0
          && exp_ar_q.size() == 0)) begin
        decoder_busy = 1'b1;
        generate_decoder_frame();
      end
    end
    reset_armed = 1'b0;
    all_ready();
    wait_quiet();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("START sch_fm_agent_tb: MODE %0d seed %0d", MODE, seed);

    rst_n        = 1'b0;
    wr.cmd_valid = 1'b0;
    wr.w_valid   = 1'b0;
    rd.cmd_valid = 1'b0;
    rd.r_ready   = 1'b0;
    axi.awready  = 1'b0;
    axi.wready   = 1'b0;
    axi.arready  = 1'b0;
    axi.bvalid   = 1'b0;
    axi.rvalid   = 1'b0;
    new_geometry(1'b1);
    all_ready();

    // a command offered in the first clock out of reset
    while (reset_left > 1) begin
      @(posedge clk);
    end
    enc_frame_id++;
    push_write(WrData, 0, 0, 0, 0);
    rd_cmd_q.push_back('{kind: RdData, slice: slices_per_row, row: 1, beat: 0, len: 0, tag: 0
                       });
    push_write(WrRowEnd, 0, 0, 0, 0);
    read_row_end(1);
    wait_quiet();
    // The single write leaves row 0 part old and part new, so the later
    // checks treat what it wrote as the old image.
    epoch++;

    if (MODE == MODE_DIRECTED) begin
      run_directed();
    end else begin
      run_random();
    end

    if (first_offers == 0 || split_bursts == 0 || aw_count == 0 || ar_count == 0
        || out_beats == 0) begin
      fail($sformatf(
           "stimulus too weak: %0d first offers, %0d split bursts, %0d writes, %0d reads",
           first_offers,
           split_bursts,
           aw_count,
           ar_count
           ));
    end
    if (MODE == MODE_RANDOM && (resets == 0 || write_waits == 0 || dec_wait_cycles == 0
        || wr_errors_sent == 0 || rd_errors_sent == 0)) begin
      fail($sformatf(
           "random stimulus too weak: %0d resets, %0d write waits, %0d dec_wait, %0d/%0d errors",
           resets,
           write_waits,
           dec_wait_cycles,
           wr_errors_sent,
           rd_errors_sent
           ));
    end
    $display("write slot checks with the agent quiet: %0d", slot_checks);
    if (slot_checks == 0) fail("the write slot limit was never checked with the agent quiet");
    if (wr_error_pulses != wr_errors_sent || rd_error_pulses != rd_errors_sent) begin
      fail($sformatf(
           "error pulses %0d/%0d for %0d/%0d error responses",
           wr_error_pulses,
           rd_error_pulses,
           wr_errors_sent,
           rd_errors_sent
           ));
    end
    if (errors == 0) begin
      $display(
          "PASS sch_fm_agent_tb: %0d frames, %0d write and %0d read bursts, %0d split, %0d resets, %0d dec_wait clocks, %0d write waits, max open %0d/%0d",
          frames_done, aw_count, ar_count, split_bursts, resets, dec_wait_cycles, write_waits,
          max_writes_open, max_reads_open);
    end else begin
      $display("FAIL sch_fm_agent_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
