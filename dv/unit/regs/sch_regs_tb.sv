// =============================================================================
// sch_regs_tb.sv : register block testbench with a reference model
// =============================================================================

module sch_regs_tb #(
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter bit SCH_HAS_BP    = 1'b1,
    parameter int RANDOM_CYCLES = 60000
);

  import sch_pkg::*;

  localparam int ERROR_LIMIT = 10;
  localparam int CYCLE_LIMIT = RANDOM_CYCLES + 400000;
  localparam int QUIET_CYCLES = 12;
  localparam int EVENTS = 13;

  // Register offsets and fields, from the interface datasheet
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_FRAME_SIZE = 12'h010;
  localparam logic [11:0] ADDR_SLICE_SIZE = 12'h014;
  localparam logic [11:0] ADDR_FORMAT = 12'h018;
  localparam logic [11:0] ADDR_FM_BASE = 12'h01C;
  localparam logic [11:0] ADDR_WIN_COL = 12'h020;
  localparam logic [11:0] ADDR_WIN_ROW = 12'h024;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h028;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h02C;
  localparam logic [11:0] ADDR_AXI_ERRORS = 12'h038;
  localparam logic [11:0] ADDR_QP_TABLE = 12'h040;
  localparam logic [11:0] ADDR_LAMBDA = 12'h080;

  localparam int EVENT_ENC_DONE = 0;
  localparam int EVENT_DEC_DONE = 1;
  localparam int EVENT_CFG_REFUSED = 6;
  localparam int EVENT_AXI_WR_ERR = 8;
  localparam int EVENT_AXI_RD_ERR = 9;
  localparam int EVENT_DEC_WAIT = 11;

  logic clk;
  logic rst_n;
  logic irq;

  sch_apb_if apb (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if enc_cfg ();
  sch_cfg_if dec_cfg ();
  sch_ctl_if ctl ();

  sch_regs #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT),
      .SCH_HAS_BP   (SCH_HAS_BP)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .apb    (apb),
      .enc_cfg(enc_cfg),
      .dec_cfg(dec_cfg),
      .ctl    (ctl),
      .irq    (irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Reference register file
  // ===========================================================================

  typedef struct {
    logic [31:0] frame_size;
    logic [31:0] slice_size;
    logic [31:0] format;
    logic [31:0] fm_base;
    logic [31:0] qp_table[16];
  } format_set_t;

  typedef struct {
    format_set_t fmt;
    logic [31:0] lambda[20];
    logic        partial;
    logic [31:0] win_col;
    logic [31:0] win_row;
  } shadow_t;

  logic        [31:0] ctrl_m;
  logic        [31:0] win_col_m;
  logic        [31:0] win_row_m;
  logic        [31:0] irq_enable_m;
  logic        [31:0] lambda_m         [20];
  format_set_t        regs_m;
  format_set_t        committed_m;
  format_set_t        dec_m;
  shadow_t            shadow_m;
  logic        [12:0] irq_status_m;
  logic        [31:0] enc_frames_m;
  logic        [31:0] dec_frames_m;
  logic        [15:0] wr_errors_m;
  logic        [15:0] rd_errors_m;
  bit                 enc_busy_m;
  bit                 dec_busy_m;
  bit                 fmt_hold_m;
  bit                 sof_held_m;
  bit                 commit_pending_m;
  longint             last_change;

  function automatic format_set_t reset_format_set();
    format_set_t value;
    value.frame_size = 32'h0438_0780;
    value.slice_size = 32'h006C_01E0;
    value.format     = 32'h0000_0480;
    value.fm_base    = 32'h0000_0000;
    for (int entry = 0; entry < 16; entry++) begin
      value.qp_table[entry] = {11'b0, 5'(entry < 3 ? 0 : entry - 3), 16'(1200 * entry - 12000)};
    end
    return value;
  endfunction

  function automatic logic [31:0] reset_lambda(input int entry);
    return 32'(5 * (1 << entry));
  endfunction

  function automatic bit same_set(input format_set_t a, input format_set_t b);
    if (a.frame_size != b.frame_size || a.slice_size != b.slice_size || a.format != b.format
        || a.fm_base != b.fm_base) begin
      return 1'b0;
    end
    foreach (a.qp_table[entry]) begin
      if (a.qp_table[entry] != b.qp_table[entry]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic reset_model();
    ctrl_m           = '0;
    win_col_m        = '0;
    win_row_m        = '0;
    irq_enable_m     = '0;
    regs_m           = reset_format_set();
    committed_m      = regs_m;
    dec_m            = regs_m;
    shadow_m.fmt     = regs_m;
    shadow_m.partial = 1'b0;
    shadow_m.win_col = '0;
    shadow_m.win_row = '0;
    for (int entry = 0; entry < 20; entry++) begin
      lambda_m[entry]        = reset_lambda(entry);
      shadow_m.lambda[entry] = lambda_m[entry];
    end
    irq_status_m     = '0;
    enc_frames_m     = '0;
    dec_frames_m     = '0;
    wr_errors_m      = '0;
    rd_errors_m      = '0;
    enc_busy_m       = 1'b0;
    dec_busy_m       = 1'b0;
    fmt_hold_m       = 1'b0;
    sof_held_m       = 1'b0;
    commit_pending_m = 1'b0;
    last_change      = -1000;
  endtask

  // ===========================================================================
  // Legality and derived values, written from the specification
  // ===========================================================================

  typedef struct {
    int frame_w;
    int frame_h;
    int slice_w;
    int slice_h;
    bit depth10;
    int bpp;
    int qp_init;
    bit partial;
    int col0;
    int col1;
    int row0;
    int row1;
  } config_t;

  function automatic config_t config_of(input format_set_t set, input bit partial,
                                        input logic [31:0] win_col, input logic [31:0] win_row);
    config_t value;
    value.frame_w = int'(set.frame_size[11:0]);
    value.frame_h = int'(set.frame_size[27:16]);
    value.slice_w = int'(set.slice_size[11:0]);
    value.slice_h = int'(set.slice_size[27:16]);
    value.depth10 = set.format[0];
    value.bpp     = int'(set.format[7:4]);
    value.qp_init = int'(set.format[12:8]);
    value.partial = partial;
    value.col0    = int'(win_col[4:0]);
    value.col1    = int'(win_col[20:16]);
    value.row0    = int'(win_row[10:0]);
    value.row1    = int'(win_row[26:16]);
    return value;
  endfunction

  function automatic int forced_reserve(input config_t value);
    if (value.depth10) begin
      return 115;
    end
    return value.bpp == 6 ? 72 : 99;
  endfunction

  function automatic int tail_reserve(input config_t value);
    return value.depth10 ? 519 : 495;
  endfunction

  function automatic bit legal(input config_t value);
    int blocks;
    int per_row;
    int rows;
    if (value.frame_w % 8 != 0 || value.frame_w < 64 || value.frame_w > 1920) begin
      return 1'b0;
    end
    if (value.slice_w % 8 != 0 || value.slice_w < 64 || value.slice_w > 1920) begin
      return 1'b0;
    end
    if (value.slice_w > value.frame_w) begin
      return 1'b0;
    end
    if (value.depth10 ? !(SCH_HAS_10BIT && value.bpp == 10) : !(value.bpp == 6 || value.bpp == 8))
    begin
      return 1'b0;
    end
    if (value.slice_h % 2 != 0 || value.slice_h < 2) begin
      return 1'b0;
    end
    blocks = (value.slice_w / 8) * (value.slice_h / 2);
    if (blocks * (16 * value.bpp - forced_reserve(value)) < tail_reserve(value)) begin
      return 1'b0;
    end
    if (value.frame_h % 2 != 0 || value.frame_h < 2 || value.frame_h > 2160
        || value.frame_h % value.slice_h != 0) begin
      return 1'b0;
    end
    if (value.qp_init > (value.depth10 ? 19 : 15)) begin
      return 1'b0;
    end
    if (value.partial) begin
      per_row = (value.frame_w + value.slice_w - 1) / value.slice_w;
      rows    = value.frame_h / value.slice_h;
      if (value.col0 > value.col1 || value.col1 >= per_row || value.row0 > value.row1
          || value.row1 >= rows) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit current_legal();
    return legal(config_of(regs_m, ctrl_m[2], win_col_m, win_row_m));
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  int unsigned seed;
  longint      cycle = 0;
  int unsigned errors = 0;

  function automatic bit chance(input int percent);
    return int'($urandom() % 100) < percent;
  endfunction

  function automatic int pick(input int low, input int high);
    return low + int'($urandom() % (high - low + 1));
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("FAIL sch_regs_tb: cycle %0d: %s", cycle, message);
    $error("%s", message);
    if (errors >= ERROR_LIMIT) begin
      $fatal(1, "too many errors");
    end
  endtask

  task automatic check_set(input string what, input sch_fmt_t fmt,
                           input sch_qpt_t [QpTableEntries-1:0] qpt, input format_set_t expected,
                           input bit derived);
    config_t value;
    int      per_row;
    int      budget;
    value = config_of(expected, 1'b0, '0, '0);
    if (fmt.frame_w != expected.frame_size[11:0] || fmt.frame_h != expected.frame_size[27:16]
        || fmt.slice_w != expected.slice_size[11:0] || fmt.slice_h != expected.slice_size[27:16]
        || fmt.depth10 != expected.format[0] || fmt.bpp != expected.format[7:4]
        || fmt.qp_init != expected.format[12:8] || fmt.fm_base != expected.fm_base) begin
      fail($sformatf("%s format fields %p differ from %p", what, fmt, expected));
    end
    for (int entry = 0; entry < QpTableEntries; entry++) begin
      if ({qpt[entry].qp, qpt[entry].th} != expected.qp_table[entry][20:0]) begin
        fail($sformatf("%s QP table entry %0d is %h", what, entry, qpt[entry]));
      end
    end
    if (derived && legal(value)) begin
      per_row = (value.frame_w + value.slice_w - 1) / value.slice_w;
      budget  = value.slice_w * value.slice_h * value.bpp;
      if (int'(fmt.spr) != per_row || int'(fmt.last_w) != value.frame_w - (per_row - 1)
          * value.slice_w || int'(fmt.budget) != budget || int'(fmt.slice_beats)
          != (budget + 127) / 128 || int'(fmt.reserve_f) != forced_reserve(
              value
          ) || int'(fmt.reserve_t) != tail_reserve(
              value
          )) begin
        fail($sformatf(
             "%s derived spr %0d last_w %0d budget %0d beats %0d reserves %0d %0d for %p",
             what,
             fmt.spr,
             fmt.last_w,
             fmt.budget,
             fmt.slice_beats,
             fmt.reserve_f,
             fmt.reserve_t,
             value
             ));
      end
    end
  endtask

  // ===========================================================================
  // Stimulus state
  // ===========================================================================

  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } apb_request_t;

  apb_request_t        apb_q                 [$];
  logic         [31:0] read_results          [$];
  bit                  slverr_results        [$];
  int                  apb_phase = 0;
  apb_request_t        apb_now;
  int                  reset_left = 3;
  bit                  first_cycle = 1'b0;
  int                  first_cycle_reads = 0;
  logic         [12:0] event_request = '0;
  bit                  take_request = 1'b0;
  bit                  sof_waiting = 1'b0;
  bit                  start_request = 1'b0;
  bit                  random_units = 1'b0;
  int                  takes = 0;
  int                  refused_takes = 0;
  int                  holds = 0;
  int                  held_reads = 0;
  int                  dec_starts = 0;
  int                  commits = 0;
  int                  same_clock_clears = 0;
  int                  same_clock_counts = 0;
  int                  legal_checks = 0;

  task automatic drive_events(input logic [12:0] events);
    ctl.enc_frame_done  = events[0];
    ctl.dec_frame_done  = events[1];
    ctl.in_drop         = events[2];
    ctl.line_short      = events[3];
    ctl.line_long       = events[4];
    ctl.sof_early       = events[5];
    ctl.cfg_refused     = events[6];
    ctl.partial_refused = events[7];
    ctl.axi_wr_err      = events[8];
    ctl.axi_rd_err      = events[9];
    ctl.parse_overrun   = events[10];
    ctl.dec_wait        = events[11];
    ctl.bp_unsupported  = events[12];
  endtask

  function automatic logic [12:0] driven_events();
    return {
      ctl.bp_unsupported,
      ctl.dec_wait,
      ctl.parse_overrun,
      ctl.axi_rd_err,
      ctl.axi_wr_err,
      ctl.partial_refused,
      ctl.cfg_refused,
      ctl.sof_early,
      ctl.line_long,
      ctl.line_short,
      ctl.in_drop,
      ctl.dec_frame_done,
      ctl.enc_frame_done
    };
  endfunction

  // ===========================================================================
  // Drivers, on the falling edge
  // ===========================================================================

  task automatic drive();
    logic [12:0] events;

    first_cycle = 1'b0;
    if (reset_left != 0) begin
      reset_left--;
      rst_n = 1'b0;
      if (reset_left == 0) begin
        rst_n       = 1'b1;
        first_cycle = 1'b1;
      end
    end

    // APB master: setup, then access, back to back
    if (apb_phase == 2) begin
      apb_phase = 0;
    end
    if (apb_phase == 1) begin
      apb.penable = 1'b1;
      apb_phase   = 2;
    end else if (apb_q.size() != 0) begin
      apb_now     = apb_q.pop_front();
      apb.psel    = 1'b1;
      apb.penable = 1'b0;
      apb.pwrite  = apb_now.write;
      apb.paddr   = apb_now.addr;
      apb.pwdata  = apb_now.data;
      apb.pstrb   = apb_now.write ? apb_now.strb : 4'b0000;
      apb.pprot   = 3'($urandom());
      apb_phase   = 1;
    end else begin
      apb.psel    = 1'b0;
      apb.penable = 1'b0;
      apb.paddr   = 12'($urandom());
      apb.pwdata  = $urandom();
    end

    // unit events
    events = event_request;
    event_request = '0;
    ctl.sof_take = take_request;
    // The ingest raises sof_pending only while the encoder is enabled.
    ctl.sof_pending = ctl.enc_en && (sof_waiting || take_request);
    ctl.dec_frame_start = start_request;
    take_request = 1'b0;
    start_request = 1'b0;
    if (random_units && rst_n) begin
      for (int index = 2; index < EVENTS; index++) begin
        if (chance(3)) begin
          events[index] = 1'b1;
        end
      end
      if (enc_busy_m && chance(4)) begin
        events[EVENT_ENC_DONE] = 1'b1;
      end
      if (dec_busy_m && chance(4)) begin
        events[EVENT_DEC_DONE] = 1'b1;
      end
      // let dec_start_allow follow the new sof_pending before it is sampled
      ctl.sof_pending = ctl.enc_en && chance(50);
      #1;
      ctl.sof_take = ctl.sof_allow && ctl.sof_pending && chance(30);
      ctl.dec_frame_start = ctl.dec_start_allow && chance(30);
    end
    drive_events(events);
  endtask

  // ===========================================================================
  // Model, just before the rising edge
  // ===========================================================================

  function automatic logic [31:0] byte_enable(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb, input logic [31:0] mask);
    logic [31:0] enable;
    enable = byte_enable(strb) & mask;
    return (old & ~enable) | (data & enable);
  endfunction

  function automatic bit mapped(input logic [11:0] addr);
    int word;
    word = int'(addr[11:2]);
    return word <= 14 || (word >= 16 && word < 52);
  endfunction

  function automatic logic [31:0] expected_read(input logic [11:0] addr);
    int word;
    word = int'(addr[11:2]);
    case (word)
      0:  return 32'h5343_4642;
      1:  return {16'h0100, 8'd30, 6'b0, SCH_HAS_BP, SCH_HAS_10BIT};
      2:  return ctrl_m;
      3:  return {28'b0, fmt_hold_m || sof_held_m, ctl.cfg_ok, dec_busy_m, enc_busy_m};
      4:  return regs_m.frame_size;
      5:  return regs_m.slice_size;
      6:  return regs_m.format;
      7:  return regs_m.fm_base;
      8:  return win_col_m;
      9:  return win_row_m;
      10: return {19'b0, irq_status_m};
      11: return irq_enable_m;
      12: return enc_frames_m;
      13: return dec_frames_m;
      14: return {rd_errors_m, wr_errors_m};
      default: begin
        if (word >= 16 && word < 32) begin
          return regs_m.qp_table[word-16];
        end
        if (word >= 32 && word < 52) begin
          return lambda_m[word-32];
        end
        return '0;
      end
    endcase
  endfunction

  task automatic sample ();
    bit                 access;
    int                 word;
    logic        [12:0] events;
    logic        [12:0] clear;
    logic        [ 3:0] error_clear;
    bit                 commit_now;
    bit                 take;
    bit                 accepted;
    bit                 format_equal;
    bit                 format_change;
    bit                 sof_held;
    bit                 quiet;
    bit                 expected_start_allow;
    logic        [31:0] expected;
    format_set_t        regs_before;
    format_set_t        committed_before;
    logic        [31:0] ctrl_before;
    logic        [31:0] win_col_before;
    logic        [31:0] win_row_before;
    logic        [31:0] lambda_before        [20];
    bit                 legal_before;
    logic        [31:0] new_ctrl;

    cycle++;
    if (!rst_n) begin
      reset_model();
      if (apb.pready !== 1'b0 || irq !== 1'b0) begin
        fail("pready or irq high in reset");
      end
      return;
    end

    access = apb.psel && apb.penable;
    word = int'(apb.paddr[11:2]);
    events = driven_events();
    take = ctl.sof_take;
    quiet = cycle - last_change > QUIET_CYCLES;
    format_equal = same_set(regs_m, committed_m);
    regs_before = regs_m;
    committed_before = committed_m;
    ctrl_before = ctrl_m;
    win_col_before = win_col_m;
    win_row_before = win_row_m;
    lambda_before = lambda_m;
    legal_before = current_legal();
    format_change = !ctrl_m[2] && ctl.cfg_ok && !format_equal;
    sof_held = ctl.sof_pending && ctrl_m[0] && !enc_busy_m && dec_busy_m && format_change;

    // outputs of the current state
    if (apb.pready !== 1'b1) begin
      fail("pready low out of reset");
    end
    if (irq !== |(irq_status_m & irq_enable_m[12:0])) begin
      fail($sformatf("irq %b with status %h enable %h", irq, irq_status_m, irq_enable_m));
    end
    if (ctl.enc_en !== ctrl_m[0]) begin
      fail("enc_en differs from CTRL.ENC_EN");
    end
    if (ctl.partial_ok !== format_equal) begin
      fail($sformatf(
           "partial_ok %b, format registers equal committed: %b", ctl.partial_ok, format_equal));
    end
    if (ctl.cfg_ok === 1'b1 && !current_legal()) begin
      fail("cfg_ok high for an illegal configuration");
    end
    if (quiet && ctl.cfg_ok !== current_legal()) begin
      fail($sformatf("cfg_ok %b after settling, expected %b", ctl.cfg_ok, current_legal()));
    end
    if (ctl.sof_allow === 1'b1 && !(ctrl_m[0] && !enc_busy_m && !(format_change && dec_busy_m)))
    begin
      fail("sof_allow while the encoder may not take a frame");
    end
    if (quiet && ctrl_m[0] && !enc_busy_m && !(format_change && dec_busy_m)
        && ctl.sof_allow !== 1'b1) begin
      fail("sof_allow low although the encoder may take a frame");
    end
    expected_start_allow = ctrl_m[1] && !dec_busy_m && !fmt_hold_m
        && !(ctl.sof_allow && format_change && ctl.sof_pending);
    if (ctl.dec_start_allow !== expected_start_allow) begin
      fail($sformatf("dec_start_allow %b, expected %b", ctl.dec_start_allow, expected_start_allow));
    end
    check_set("encoder set", enc_cfg.fmt, enc_cfg.qpt, shadow_m.fmt, 1'b1);
    if (enc_cfg.win.partial !== shadow_m.partial
        || enc_cfg.win.win_col0 !== shadow_m.win_col[4:0]
        || enc_cfg.win.win_col1 !== shadow_m.win_col[20:16]
        || enc_cfg.win.win_row0 !== shadow_m.win_row[10:0]
        || enc_cfg.win.win_row1 !== shadow_m.win_row[26:16]) begin
      fail($sformatf("encoder window %p", enc_cfg.win));
    end
    foreach (shadow_m.lambda[entry]) begin
      if (enc_cfg.lambda[entry] !== shadow_m.lambda[entry][23:0]) begin
        fail($sformatf("encoder lambda %0d is %h", entry, enc_cfg.lambda[entry]));
      end
    end
    check_set("decoder set", dec_cfg.fmt, dec_cfg.qpt, dec_m, 1'b1);

    // APB access
    if (access) begin
      expected = apb.pwrite || !mapped(apb.paddr) ? '0 : expected_read(apb.paddr);
      if (apb.prdata !== expected || apb.pslverr !== !mapped(apb.paddr)) begin
        fail($sformatf(
             "%s %h: prdata %h pslverr %b, expected %h %b",
             apb.pwrite ? "write" : "read",
             apb.paddr,
             apb.prdata,
             apb.pslverr,
             expected,
             !mapped(
                 apb.paddr
             )
             ));
      end
      if (first_cycle && !apb.pwrite) begin
        first_cycle_reads++;
      end
      if (!apb.pwrite && word == 3 && sof_held_m && !fmt_hold_m) begin
        held_reads++;
      end
      read_results.push_back(apb.prdata);
      slverr_results.push_back(apb.pslverr);
    end

    // register writes
    clear       = '0;
    error_clear = '0;
    commit_now  = 1'b0;
    if (access && apb.pwrite) begin
      case (word)
        2: begin
          new_ctrl = merge(ctrl_m, apb.pwdata, apb.pstrb, 32'h7);
          if (new_ctrl[2] != ctrl_m[2]) begin
            last_change = cycle;
          end
          if (apb.pstrb[0] && apb.pwdata[3]) begin
            commit_pending_m = 1'b1;
          end
          ctrl_m = new_ctrl;
        end
        4: begin
          regs_m.frame_size = merge(regs_m.frame_size, apb.pwdata, apb.pstrb, 32'h0FFF_0FFF);
          last_change = cycle;
        end
        5: begin
          regs_m.slice_size = merge(regs_m.slice_size, apb.pwdata, apb.pstrb, 32'h0FFF_0FFF);
          last_change = cycle;
        end
        6: begin
          regs_m.format = merge(regs_m.format, apb.pwdata, apb.pstrb, 32'h0000_1FF1);
          last_change   = cycle;
        end
        7:  regs_m.fm_base = merge(regs_m.fm_base, apb.pwdata, apb.pstrb, 32'hFFFF_FFF0);
        8: begin
          win_col_m   = merge(win_col_m, apb.pwdata, apb.pstrb, 32'h001F_001F);
          last_change = cycle;
        end
        9: begin
          win_row_m   = merge(win_row_m, apb.pwdata, apb.pstrb, 32'h07FF_07FF);
          last_change = cycle;
        end
        10: clear = apb.pwdata[12:0] & byte_enable(apb.pstrb) [12:0];
        11: irq_enable_m = merge(irq_enable_m, apb.pwdata, apb.pstrb, 32'h0000_1FFF);
        14: error_clear = apb.pstrb;
        default: begin
          if (word >= 16 && word < 32) begin
            regs_m.qp_table[word-16] =
                merge(regs_m.qp_table[word-16], apb.pwdata, apb.pstrb, 32'h001F_FFFF);
          end
          if (word >= 32 && word < 52) begin
            lambda_m[word-32] = merge(lambda_m[word-32], apb.pwdata, apb.pstrb, 32'h00FF_FFFF);
          end
        end
      endcase
    end

    // A COMMIT is decided once the derived values have settled. The tests
    // only leave one waiting on a legal configuration, where cfg_ok shows
    // the moment.
    if (commit_pending_m && last_change != cycle && (quiet || ctl.cfg_ok === 1'b1)) begin
      commit_pending_m = 1'b0;
      commit_now       = 1'b1;
      if (legal_before) begin
        commits++;
      end else begin
        events[EVENT_CFG_REFUSED] = 1'b1;
      end
    end

    // interrupts and counters
    if ((clear & events) != 0) begin
      same_clock_clears++;
    end
    irq_status_m = (irq_status_m & ~clear) | events;
    enc_frames_m += 32'(events[EVENT_ENC_DONE]);
    dec_frames_m += 32'(events[EVENT_DEC_DONE]);
    if (events[EVENT_AXI_WR_ERR] && wr_errors_m != 16'hFFFF) begin
      wr_errors_m++;
    end
    if (events[EVENT_AXI_RD_ERR] && rd_errors_m != 16'hFFFF) begin
      rd_errors_m++;
    end
    if (error_clear != 0 && (events[EVENT_AXI_WR_ERR] || events[EVENT_AXI_RD_ERR])) begin
      same_clock_counts++;
    end
    {rd_errors_m, wr_errors_m} = {rd_errors_m, wr_errors_m} & ~byte_enable(error_clear);

    // frames
    if (take) begin
      if (ctl.sof_allow !== 1'b1) begin
        fail("test stimulus: a take without sof_allow");
      end
      accepted = ctl.cfg_ok && (!ctrl_before[2] || format_equal);
      takes++;
      refused_takes += int'(!accepted);
      shadow_m.fmt     = regs_before;
      shadow_m.lambda  = lambda_before;
      shadow_m.partial = ctrl_before[2];
      shadow_m.win_col = win_col_before;
      shadow_m.win_row = win_row_before;
      if (accepted) begin
        enc_busy_m = 1'b1;
        fmt_hold_m = format_change;
        holds += int'(format_change);
      end
    end else if (events[EVENT_ENC_DONE]) begin
      enc_busy_m = 1'b0;
      fmt_hold_m = 1'b0;
    end
    if (commit_now && legal_before) begin
      committed_m = regs_before;
    end else if (events[EVENT_ENC_DONE] && !shadow_m.partial) begin
      committed_m = shadow_m.fmt;
    end
    if (ctl.dec_frame_start) begin
      dec_starts++;
      dec_busy_m = 1'b1;
      dec_m      = committed_before;
    end else if (events[EVENT_DEC_DONE]) begin
      dec_busy_m = 1'b0;
    end
    sof_held_m = sof_held;
  endtask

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
      $display("FAIL sch_regs_tb: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Sequences
  // ===========================================================================

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    apb_q.push_back('{write: 1'b1, addr: addr, data: data, strb: strb});
  endtask

  task automatic apb_read(input logic [11:0] addr);
    apb_q.push_back('{write: 1'b0, addr: addr, data: '0, strb: '0});
  endtask

  task automatic wait_apb();
    while (apb_q.size() != 0 || apb_phase != 0) begin
      @(posedge clk);
    end
  endtask

  task automatic settle();
    wait_apb();
    repeat (QUIET_CYCLES + 2) @(posedge clk);
  endtask

  task automatic pulse(input int event_index);
    event_request[event_index] = 1'b1;
    @(posedge clk);
  endtask

  task automatic take_frame();
    while (ctl.sof_allow !== 1'b1) begin
      @(posedge clk);
    end
    take_request = 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  task automatic start_decoder();
    while (ctl.dec_start_allow !== 1'b1) begin
      @(posedge clk);
    end
    start_request = 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  task automatic write_config(input config_t value);
    apb_write(ADDR_FRAME_SIZE, {4'b0, 12'(value.frame_h), 4'b0, 12'(value.frame_w)});
    apb_write(ADDR_SLICE_SIZE, {4'b0, 12'(value.slice_h), 4'b0, 12'(value.slice_w)});
    apb_write(ADDR_FORMAT, {19'b0, 5'(value.qp_init), 4'(value.bpp), 3'b0, value.depth10});
    apb_write(ADDR_WIN_COL, {11'b0, 5'(value.col1), 11'b0, 5'(value.col0)});
    apb_write(ADDR_WIN_ROW, {5'b0, 11'(value.row1), 5'b0, 11'(value.row0)});
  endtask

  function automatic config_t make_config(input int frame_w, input int frame_h, input int slice_w,
                                          input int slice_h, input bit depth10, input int bpp,
                                          input int qp_init);
    config_t value;
    value = '{frame_w, frame_h, slice_w, slice_h, depth10, bpp, qp_init, 1'b0, 0, 0, 0, 0};
    return value;
  endfunction

  // Writes a configuration, checks CFG_OK against the specification and,
  // when legal, takes a frame to see the derived values in the encoder set.
  task automatic legality_case(input config_t value);
    // fields keep only the bits their registers hold
    value.frame_w %= 4096;
    value.frame_h %= 4096;
    value.slice_w %= 4096;
    value.slice_h %= 4096;
    value.bpp %= 16;
    value.qp_init %= 32;
    value.col0 %= 32;
    value.col1 %= 32;
    value.row0 %= 2048;
    value.row1 %= 2048;
    write_config(value);
    apb_write(ADDR_CTRL, {29'b0, value.partial, 2'b01});
    wait_apb();
    apb_read(ADDR_STATUS);
    settle();
    apb_read(ADDR_STATUS);
    wait_apb();
    legal_checks++;
    if (read_results[$][2] !== legal(value)) begin
      fail($sformatf("CFG_OK %b for %p", read_results[$][2], value));
    end
    if (legal(value)) begin
      take_frame();
      if (enc_busy_m) begin
        pulse(EVENT_ENC_DONE);
      end
    end
  endtask

  // COMMIT of an illegal configuration must set CFG_REFUSED.
  task automatic commit_refused(input config_t value);
    write_config(value);
    apb_write(ADDR_IRQ_STATUS, 32'h1FFF);
    settle();
    apb_write(ADDR_CTRL, 32'h8);
    settle();
    apb_read(ADDR_IRQ_STATUS);
    wait_apb();
    if (!read_results[$][EVENT_CFG_REFUSED]) begin
      fail($sformatf("COMMIT of %p did not set CFG_REFUSED", value));
    end
  endtask

  // Smallest SLICE_H per SLICE_W and rate, from the slice format table
  task automatic smallest_slices();
    int widths[] = '{64, 72, 80, 88, 96, 136, 144, 160, 168, 480};
    int heights[3][] = '{
        '{6, 6, 6, 4, 4, 4, 4, 4, 2, 2},
        '{6, 4, 4, 4, 4, 4, 2, 2, 2, 2},
        '{4, 4, 4, 4, 2, 2, 2, 2, 2, 2}
    };
    int bpps[3] = '{6, 8, 10};
    config_t value;
    for (int rate = 0; rate < 3; rate++) begin
      foreach (widths[index]) begin
        value = make_config(
            widths[index],
            heights[rate][index] * 12,
            widths[index],
            heights[rate][index],
            rate == 2,
            bpps[rate],
            2
        );
        if (legal(value) != (rate != 2 || SCH_HAS_10BIT)) begin
          fail($sformatf("testbench legality disagrees with the table for %p", value));
        end
        legality_case(value);
        if (heights[rate][index] > 2) begin
          value.slice_h = heights[rate][index] - 2;
          value.frame_h = value.slice_h * 12;
          if (legal(value)) begin
            fail($sformatf("testbench legality disagrees with the table for %p", value));
          end
          legality_case(value);
        end
      end
    end
  endtask

  task automatic rule_cases();
    config_t base;
    config_t value;
    base = make_config(1920, 1080, 480, 108, 1'b0, 8, 4);
    legality_case(base);
    value = base;
    value.frame_w = 1924;
    legality_case(value);
    value.frame_w = 1928;
    legality_case(value);
    value.frame_w = 56;
    value.slice_w = 64;
    legality_case(value);
    value.frame_w = 64;
    legality_case(value);
    value = base;
    value.slice_w = 1920;
    legality_case(value);
    value.slice_w = 1928;
    legality_case(value);
    // a slice wider than the frame is refused, one as wide is not
    value = make_config(480, 1080, 488, 108, 1'b0, 8, 4);
    legality_case(value);
    commit_refused(value);
    value.slice_w = 480;
    legality_case(value);
    value = base;
    value.frame_h = 2160;
    legality_case(value);
    value.frame_h = 2268;
    legality_case(value);
    value.frame_h = 1081;
    legality_case(value);
    value = base;
    value.frame_h = 1000;
    legality_case(value);
    value.frame_h = 0;
    legality_case(value);
    value = base;
    value.slice_h = 0;
    legality_case(value);
    value.slice_h = 27;
    legality_case(value);
    value = base;
    value.depth10 = 1'b1;
    value.bpp = 10;
    legality_case(value);
    value.qp_init = 19;
    legality_case(value);
    value.qp_init = 20;
    legality_case(value);
    value.bpp = 8;
    value.qp_init = 4;
    legality_case(value);
    value = base;
    value.bpp = 10;
    legality_case(value);
    value.bpp = 6;
    legality_case(value);
    value.qp_init = 15;
    legality_case(value);
    value.qp_init = 16;
    legality_case(value);
    // windows
    value = make_config(1000, 1080, 96, 108, 1'b0, 8, 4);
    value.partial = 1'b1;
    value.col0 = 3;
    value.col1 = 10;
    value.row0 = 2;
    value.row1 = 9;
    legality_case(value);
    value.col1 = 11;
    legality_case(value);
    value.col1 = 10;
    value.row1 = 10;
    legality_case(value);
    value.row1 = 9;
    value.col0 = 10;
    value.row0 = 9;
    legality_case(value);
    value.col0 = 11;
    legality_case(value);
    value.col0 = 3;
    value.row0 = 10;
    legality_case(value);
    value.partial = 1'b0;
    legality_case(value);
  endtask

  task automatic random_legality(input int count);
    config_t value;
    for (int index = 0; index < count; index++) begin
      value.slice_w = 8 * pick(7, 241);
      value.frame_w = chance(80) ? value.slice_w * pick(1, 30) - 8 * pick(0, 7) :
          8 * pick(7, 241) + (chance(20) ? 4 : 0);
      value.slice_h = chance(80) ? 2 * pick(1, 8) : pick(0, 300);
      value.frame_h = chance(80) ? value.slice_h * pick(1, 40) : pick(0, 2200);
      value.depth10 = chance(30);
      value.bpp = chance(90) ? (value.depth10 ? 10 : (chance(50) ? 6 : 8)) : pick(0, 15);
      value.qp_init = pick(0, 21);
      value.partial = chance(30);
      value.col0 = pick(0, 31);
      value.col1 = pick(value.col0, 31);
      value.row0 = pick(0, 20);
      value.row1 = pick(value.row0, 40);
      legality_case(value);
    end
  endtask

  task automatic status_is(input string what, input logic [3:0] bits);
    apb_read(ADDR_STATUS);
    wait_apb();
    if (read_results[$][3:0] !== bits) begin
      fail($sformatf("%s: STATUS %h, expected %h", what, read_results[$][3:0], bits));
    end
  endtask

  // Shadows, commit and the format-change hold
  task automatic frame_rules();
    config_t first_set;
    config_t second_set;

    first_set  = make_config(256, 64, 128, 16, 1'b0, 8, 3);
    second_set = make_config(256, 64, 64, 16, 1'b0, 6, 5);

    // shadows copy at the take and ignore later writes
    write_config(first_set);
    apb_write(ADDR_FM_BASE, 32'h1234_5670);
    apb_write(ADDR_LAMBDA + 12'h8, 32'h00AB_CDEF);
    apb_write(ADDR_QP_TABLE + 12'h4, 32'h0003_FFF0);
    apb_write(ADDR_CTRL, 32'h1);
    settle();
    take_frame();
    apb_write(ADDR_FM_BASE, 32'h7654_3210);
    apb_write(ADDR_LAMBDA + 12'h8, 32'h0000_0001);
    settle();
    status_is("frame running", 4'b1101);

    // a full frame commits its shadow set at its end
    pulse(EVENT_ENC_DONE);
    apb_write(ADDR_CTRL, 32'h2);
    settle();
    start_decoder();
    if (dec_cfg.fmt.fm_base !== 32'h1234_5670) begin
      fail("the decoder set does not hold the committed frame's base");
    end
    pulse(EVENT_DEC_DONE);

    // a partial frame does not commit
    apb_write(ADDR_CTRL, 32'h0);
    apb_write(ADDR_FM_BASE, 32'h1234_5670);
    apb_write(ADDR_WIN_COL, 32'h0001_0000);
    apb_write(ADDR_WIN_ROW, 32'h0003_0001);
    apb_write(ADDR_CTRL, 32'h5);
    settle();
    take_frame();
    write_config(second_set);
    apb_write(ADDR_WIN_COL, 32'h0001_0000);
    apb_write(ADDR_WIN_ROW, 32'h0003_0001);
    apb_write(ADDR_CTRL, 32'hD);
    settle();
    pulse(EVENT_ENC_DONE);
    @(posedge clk);
    if (ctl.partial_ok !== 1'b1) begin
      fail("the end of a partial frame changed the committed set");
    end
    apb_write(ADDR_CTRL, 32'h0);
    apb_write(ADDR_FRAME_SIZE, 32'h0040_0080);
    apb_write(ADDR_CTRL, 32'h5);
    settle();
    take_frame();
    if (refused_takes == 0) begin
      fail("a partial frame with a changed format set was not refused");
    end
    apb_write(ADDR_CTRL, 32'h0);
    write_config(first_set);
    settle();

    // COMMIT copies legal registers, refuses illegal ones, and wins over an
    // encoder frame end in the same clock
    write_config(second_set);
    apb_write(ADDR_CTRL, 32'h8);
    settle();
    if (ctl.partial_ok !== 1'b1) begin
      fail("COMMIT did not copy the registers");
    end
    apb_write(ADDR_IRQ_STATUS, 32'h1FFF);
    apb_write(ADDR_FRAME_SIZE, 32'h0040_0101);
    settle();
    apb_write(ADDR_CTRL, 32'h8);
    settle();
    apb_read(ADDR_IRQ_STATUS);
    wait_apb();
    if (!read_results[$][EVENT_CFG_REFUSED]) begin
      fail("COMMIT of an illegal configuration did not set CFG_REFUSED");
    end
    write_config(first_set);
    apb_write(ADDR_CTRL, 32'h1);
    settle();
    take_frame();
    write_config(second_set);
    apb_write(ADDR_FM_BASE, 32'h0BAD_0000);
    settle();
    apb_write(ADDR_CTRL, 32'h9);
    while (apb_phase != 1) begin
      @(posedge clk);
    end
    event_request[EVENT_ENC_DONE] = 1'b1;
    settle();
    if (ctl.partial_ok !== 1'b1) begin
      fail("COMMIT in the clock of a frame end lost to the frame end");
    end

    // a COMMIT while the derived values are recomputed waits for them
    write_config(first_set);
    apb_write(ADDR_CTRL, 32'h8);
    settle();
    if (ctl.partial_ok !== 1'b1) begin
      fail("a COMMIT right after a format write did not take effect");
    end

    // the decoder set changes only at a decoder frame start
    apb_write(ADDR_CTRL, 32'h2);
    settle();
    start_decoder();
    write_config(second_set);
    apb_write(ADDR_CTRL, 32'hA);
    settle();
    if (same_set(dec_m, committed_m)) begin
      fail("test stimulus: the decoder set already equals the new committed set");
    end
    pulse(EVENT_DEC_DONE);
    start_decoder();
    pulse(EVENT_DEC_DONE);

    // format-change hold: the frame waits for the running decoder frame,
    // and the decoder waits for the frame to commit
    write_config(first_set);
    settle();
    start_decoder();
    apb_write(ADDR_CTRL, 32'h3);
    settle();
    if (ctl.sof_allow !== 1'b0) begin
      fail("sof_allow with a format change while the decoder runs");
    end
    status_is("decoder running, change waiting", 4'b0110);
    pulse(EVENT_DEC_DONE);
    @(posedge clk);
    if (ctl.sof_allow !== 1'b1 || ctl.dec_start_allow !== 1'b1) begin
      fail("with no SOF waiting the decoder does not go on with the old set");
    end
    start_decoder();
    sof_waiting = 1'b1;
    @(posedge clk);
    if (ctl.sof_allow !== 1'b0) begin
      fail("sof_allow with a format change while the decoder runs");
    end
    pulse(EVENT_DEC_DONE);
    @(posedge clk);
    if (ctl.sof_allow !== 1'b1 || ctl.dec_start_allow !== 1'b0) begin
      fail("after the decoder frame the waiting change is not offered first");
    end
    take_frame();
    sof_waiting = 1'b0;
    status_is("format change taken", 4'b1101);
    repeat (5) @(posedge clk);
    if (ctl.dec_start_allow !== 1'b0) begin
      fail("dec_start_allow during FMT_HOLD");
    end
    pulse(EVENT_ENC_DONE);
    @(posedge clk);
    status_is("format change committed", 4'b0100);
    if (ctl.partial_ok !== 1'b1) begin
      fail("the format change did not commit");
    end
    start_decoder();
    pulse(EVENT_DEC_DONE);
    apb_write(ADDR_CTRL, 32'h0);
    settle();
  endtask

  // Format changes taken or held whatever DEC_EN does
  task automatic held_sof_rules();
    config_t first_set;
    config_t second_set;

    first_set  = make_config(256, 64, 128, 16, 1'b0, 8, 3);
    second_set = make_config(256, 64, 64, 16, 1'b0, 6, 5);

    // taken with DEC_EN clear, then DEC_EN set
    write_config(second_set);
    apb_write(ADDR_CTRL, 32'h1);
    settle();
    take_frame();
    status_is("format change taken with DEC_EN clear", 4'b1101);
    apb_write(ADDR_CTRL, 32'h3);
    settle();
    if (ctl.dec_start_allow !== 1'b0) begin
      fail("dec_start_allow before a change taken with DEC_EN clear committed");
    end
    pulse(EVENT_ENC_DONE);
    @(posedge clk);
    if (ctl.dec_start_allow !== 1'b1) begin
      fail("dec_start_allow low after the format change committed");
    end
    start_decoder();
    if (dec_cfg.fmt.slice_w !== 12'd64) begin
      fail("the decoder started without the committed change");
    end

    // Held behind a running decoder frame, with DEC_EN cleared during the
    // hold and then before the SOF arrives. FMT_HOLD rises one clock after
    // the SOF.
    for (int early = 0; early < 2; early++) begin
      write_config(early != 0 ? second_set : first_set);
      apb_write(ADDR_CTRL, early != 0 ? 32'h1 : 32'h3);
      settle();
      apb_read(ADDR_STATUS);
      while (apb_phase != 1) begin
        @(posedge clk);
      end
      sof_waiting = 1'b1;
      wait_apb();
      if (read_results[$][3:0] !== 4'b0110) begin
        fail($sformatf("STATUS %h in the clock the SOF arrived", read_results[$][3:0]));
      end
      status_is("format change held", 4'b1110);
      if (early == 0) begin
        apb_write(ADDR_CTRL, 32'h1);
        settle();
      end
      if (ctl.sof_allow !== 1'b0) begin
        fail("sof_allow for a held format change with DEC_EN clear");
      end
      status_is("format change held with DEC_EN clear", 4'b1110);
      pulse(EVENT_DEC_DONE);
      take_frame();
      sof_waiting = 1'b0;
      status_is("held format change taken", 4'b1101);
      apb_write(ADDR_CTRL, 32'h3);
      settle();
      if (ctl.dec_start_allow !== 1'b0) begin
        fail("dec_start_allow before a held change committed");
      end
      pulse(EVENT_ENC_DONE);
      @(posedge clk);
      start_decoder();
    end
    pulse(EVENT_DEC_DONE);
    apb_write(ADDR_CTRL, 32'h0);
    settle();
  endtask

  // W1C and WC against an event in the same clock, and saturation
  task automatic concurrent_rules();
    apb_write(ADDR_IRQ_ENABLE, 32'h1FFF);
    apb_write(ADDR_IRQ_STATUS, 32'h1FFF);
    wait_apb();
    pulse(EVENT_DEC_WAIT);
    apb_write(ADDR_IRQ_STATUS, 32'h0800);
    while (apb_phase != 1) begin
      @(posedge clk);
    end
    event_request[EVENT_DEC_WAIT] = 1'b1;
    wait_apb();
    apb_read(ADDR_IRQ_STATUS);
    wait_apb();
    if (!read_results[$][EVENT_DEC_WAIT]) begin
      fail("a W1C clear beat a DEC_WAIT event in the same clock");
    end

    pulse(EVENT_AXI_WR_ERR);
    pulse(EVENT_AXI_RD_ERR);
    apb_write(ADDR_AXI_ERRORS, 32'h0, 4'hF);
    while (apb_phase != 1) begin
      @(posedge clk);
    end
    event_request[EVENT_AXI_WR_ERR] = 1'b1;
    event_request[EVENT_AXI_RD_ERR] = 1'b1;
    wait_apb();
    apb_read(ADDR_AXI_ERRORS);
    wait_apb();
    if (read_results[$] !== '0) begin
      fail("a WC clear did not leave AXI_ERRORS at zero against increments");
    end

    for (int index = 0; index < 65540; index++) begin
      event_request[EVENT_AXI_WR_ERR] = 1'b1;
      event_request[EVENT_AXI_RD_ERR] = index % 2 == 0;
      @(posedge clk);
    end
    apb_read(ADDR_AXI_ERRORS);
    wait_apb();
    if (read_results[$] !== 32'h8002_FFFF) begin
      fail($sformatf("AXI_ERRORS %h after saturating increments", read_results[$]));
    end
    apb_write(ADDR_AXI_ERRORS, 32'h0, 4'b0011);
    apb_read(ADDR_AXI_ERRORS);
    wait_apb();
  endtask

  // Every mapped register with random data and strobes, then unmapped ones
  task automatic access_types();
    logic [11:0] addr;
    for (int round = 0; round < 3; round++) begin
      for (int word = 0; word < 64; word++) begin
        addr = 12'(4 * word);
        if (addr == ADDR_CTRL) begin
          apb_write(addr, $urandom() & ~32'h8, 4'($urandom()));
        end else begin
          apb_write(addr, $urandom(), 4'($urandom()));
        end
        apb_read(addr);
        apb_read(addr | 12'(pick(1, 3)));
      end
    end
    for (int index = 0; index < 200; index++) begin
      addr = 12'($urandom());
      apb_write(addr, $urandom(), 4'($urandom()));
      apb_read(addr);
    end
    settle();
  endtask

  // Register traffic and unit events at random, against the model
  task automatic random_traffic(input int cycles);
    logic [11:0] addr;
    logic [31:0] data;
    random_units = 1'b1;
    for (int index = 0; index < cycles; index++) begin
      @(posedge clk);
      if (apb_q.size() == 0 && apb_phase == 0 && chance(30)) begin
        case (pick(
            0, 9
        ))
          0: addr = ADDR_FRAME_SIZE;
          1: addr = ADDR_SLICE_SIZE;
          2: addr = ADDR_FORMAT;
          3: addr = ADDR_CTRL;
          4: addr = ADDR_IRQ_STATUS;
          5: addr = ADDR_AXI_ERRORS;
          6: addr = ADDR_QP_TABLE + 12'(4 * pick(0, 15));
          7: addr = ADDR_FM_BASE;
          8: addr = ADDR_STATUS;
          default: addr = 12'(4 * pick(0, 63));
        endcase
        data = $urandom();
        if (addr == ADDR_FRAME_SIZE && chance(70)) begin
          data = chance(50) ? 32'h0040_0100 : 32'h0438_0780;
        end
        if (addr == ADDR_SLICE_SIZE && chance(70)) begin
          data = chance(50) ? 32'h0010_0040 : 32'h006C_01E0;
        end
        if (addr == ADDR_FORMAT && chance(80)) begin
          data = chance(50) ? 32'h0000_0480 : 32'h0000_0360;
        end
        if (addr == ADDR_CTRL) begin
          // COMMIT only with settled registers and PARTIAL kept, so that the
          // model can place its decision
          data[2] = chance(90) ? ctrl_m[2] : !ctrl_m[2];
          if (cycle - last_change <= QUIET_CYCLES + 2 || data[2] != ctrl_m[2]) begin
            data[3] = 1'b0;
          end
          apb_write(addr, data, 4'b0001);
        end else if (chance(40)) begin
          apb_read(addr);
        end else begin
          apb_write(addr, data, chance(70) ? 4'hF : 4'($urandom()));
        end
      end
    end
    random_units = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("START sch_regs_tb: SCH_HAS_10BIT %0d SCH_HAS_BP %0d seed %0d", SCH_HAS_10BIT,
             SCH_HAS_BP, seed);

    rst_n       = 1'b0;
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
    apb.paddr   = '0;
    apb.pwdata  = '0;
    apb.pstrb   = '0;
    apb.pprot   = '0;
    drive_events('0);
    ctl.sof_take        = 1'b0;
    ctl.sof_pending     = 1'b0;
    ctl.dec_frame_start = 1'b0;
    reset_model();

    // reset values, with the first access in the first clock out of reset
    while (reset_left > 2) begin
      @(posedge clk);
    end
    for (int word = 0; word < 64; word++) begin
      apb_read(12'(4 * word));
    end
    wait_apb();
    if (first_cycle_reads == 0) begin
      fail("no access completed in the first clock after reset");
    end

    access_types();
    reset_left = 2;
    repeat (4) @(posedge clk);
    for (int word = 0; word < 64; word++) begin
      apb_read(12'(4 * word));
    end
    wait_apb();

    rule_cases();
    smallest_slices();
    random_legality(300);
    frame_rules();
    held_sof_rules();
    concurrent_rules();
    random_traffic(RANDOM_CYCLES);

    // reset in the middle of traffic
    random_units = 1'b1;
    repeat (50) @(posedge clk);
    reset_left   = 2;
    random_units = 1'b0;
    repeat (4) @(posedge clk);
    random_traffic(2000);
    settle();

    if (takes == 0 || holds == 0 || held_reads == 0 || dec_starts == 0 || commits == 0
        || same_clock_clears == 0 || same_clock_counts == 0 || legal_checks == 0) begin
      fail($sformatf(
           "stimulus too weak: %0d takes, %0d holds, %0d held reads, %0d decoder starts, %0d commits, %0d/%0d same-clock clears",
           takes,
           holds,
           held_reads,
           dec_starts,
           commits,
           same_clock_clears,
           same_clock_counts
           ));
    end
    if (errors == 0) begin
      $display(
          "PASS sch_regs_tb: %0d legality cases, %0d takes (%0d refused), %0d holds, %0d held reads, %0d commits, %0d decoder starts",
          legal_checks, takes, refused_takes, holds, held_reads, commits, dec_starts);
    end else begin
      $display("FAIL sch_regs_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
