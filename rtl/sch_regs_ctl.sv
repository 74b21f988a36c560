// =============================================================================
// sch_regs_ctl.sv : shadows, commit, frame sequencing and interrupts
// =============================================================================

module sch_regs_ctl
  import sch_pkg::*;
  import sch_regs_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    // current registers with their derived values
    input  logic                                             enc_en,
    input  logic                                             dec_en,
    input  sch_fmt_t                                         fmt,
    input  sch_win_t                                         win,
    input  sch_qpt_t       [QpTableEntries-1:0]              qpt,
    input  logic           [ LambdaEntries-1:0][LambdaW-1:0] lambda,
    input  logic           [     IrqEvents-1:0]              irq_enable,
    input  logic                                             settled,
    input  logic                                             legal,
    // side effects of register writes
    input  logic                                             recompute,
    input  logic                                             commit_request,
    input  logic           [     IrqEvents-1:0]              irq_clear,
    input  logic           [               3:0]              errors_clear,
    // units
           sch_cfg_if.src                                    enc_cfg,
           sch_cfg_if.src                                    dec_cfg,
           sch_ctl_if.regs                                   ctl,
    // read-only registers
    output logic           [               3:0]              status,
    output logic           [     IrqEvents-1:0]              irq_status,
    output logic           [              31:0]              enc_frames,
    output logic           [              31:0]              dec_frames,
    output logic           [              31:0]              axi_errors,
    output logic                                             irq
);

  localparam int ERROR_COUNT_W = 16;

  // ===========================================================================
  // Committed format set
  // ===========================================================================

  sch_fmt_t                      committed_fmt;
  sch_qpt_t [QpTableEntries-1:0] committed_qpt;
  logic                          format_equal;
  logic                          cfg_ok;
  logic                          commit_waiting;
  logic                          commit_decide;
  logic                          commit_registers;
  logic                          commit_refused;
  logic                          commit_encoded;

  // Derived values follow from the fields, so only the fields are compared.
  assign format_equal = fmt.frame_w == committed_fmt.frame_w
      && fmt.frame_h == committed_fmt.frame_h && fmt.slice_w == committed_fmt.slice_w
      && fmt.slice_h == committed_fmt.slice_h && fmt.depth10 == committed_fmt.depth10
      && fmt.bpp == committed_fmt.bpp && fmt.qp_init == committed_fmt.qp_init
      && fmt.fm_base == committed_fmt.fm_base && qpt == committed_qpt;
  assign cfg_ok = legal && settled;

  // A COMMIT that arrives while the derived values are being recomputed
  // waits for them, so that its legality is that of the registers it copies.
  assign commit_decide = (commit_request || commit_waiting) && settled && !recompute;
  assign commit_registers = commit_decide && legal;
  assign commit_refused = commit_decide && !legal;
  assign commit_encoded = ctl.enc_frame_done && !enc_cfg.win.partial;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_waiting <= 1'b0;
      committed_fmt  <= reset_fmt();
      committed_qpt  <= reset_qpt();
    end else begin
      commit_waiting <= (commit_request || commit_waiting) && !commit_decide;
      // COMMIT is the later request when it meets the end of an encode
      if (commit_registers) begin
        committed_fmt <= fmt;
        committed_qpt <= qpt;
      end else if (commit_encoded) begin
        committed_fmt <= enc_cfg.fmt;
        committed_qpt <= enc_cfg.qpt;
      end
    end
  end

  // ===========================================================================
  // Encoder frames
  // ===========================================================================

  logic enc_busy;
  logic dec_busy;
  logic fmt_hold;
  logic fmt_wait;
  logic format_change;
  logic take_accepted;

  // A full frame with a new format set, taken while a decoder frame runs or
  // before it has committed, would have the decoder parse new slices with the
  // old set. DEC_EN can change at any time, so it takes no part here.
  assign format_change = !win.partial && cfg_ok && !format_equal;
  assign take_accepted = ctl.sof_take && cfg_ok && (!win.partial || format_equal);

  assign ctl.enc_en = enc_en;
  assign ctl.cfg_ok = cfg_ok;
  assign ctl.partial_ok = format_equal;
  assign ctl.sof_allow = enc_en && settled && !enc_busy && !(format_change && dec_busy);

  // SOF of a format-changing frame held for the running decoder frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fmt_wait <= 1'b0;
    end else begin
      fmt_wait <= ctl.sof_pending && !ctl.sof_allow && !enc_busy && format_change && dec_busy;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enc_busy <= 1'b0;
      fmt_hold <= 1'b0;
    end else if (take_accepted) begin
      enc_busy <= 1'b1;
      fmt_hold <= format_change;
    end else if (ctl.enc_frame_done) begin
      enc_busy <= 1'b0;
      fmt_hold <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enc_cfg.fmt <= reset_fmt();
      enc_cfg.qpt <= reset_qpt();
      enc_cfg.win <= '0;
      for (int entry = 0; entry < LambdaEntries; entry++) begin
        enc_cfg.lambda[entry] <= LambdaW'(reset_lambda(entry));
      end
    end else if (ctl.sof_take) begin
      enc_cfg.fmt    <= fmt;
      enc_cfg.qpt    <= qpt;
      enc_cfg.win    <= win;
      enc_cfg.lambda <= lambda;
    end
  end

  // ===========================================================================
  // Decoder frames
  // ===========================================================================

  // The decoder must not start in the clock that a format-changing frame is
  // taken, so it yields while such a frame's SOF waits at the input and the
  // take is allowed.
  assign ctl.dec_start_allow = dec_en && !dec_busy && !fmt_hold
      && !(ctl.sof_allow && format_change && ctl.sof_pending);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_busy <= 1'b0;
    end else if (ctl.dec_frame_start) begin
      dec_busy <= 1'b1;
    end else if (ctl.dec_frame_done) begin
      dec_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_cfg.fmt <= reset_fmt();
      dec_cfg.qpt <= reset_qpt();
    end else if (ctl.dec_frame_start) begin
      dec_cfg.fmt <= committed_fmt;
      dec_cfg.qpt <= committed_qpt;
    end
  end

  // The decoder has no use for the window or the lambda table.
  assign dec_cfg.win = '0;
  assign dec_cfg.lambda = '0;

  always_comb begin
    status                = '0;
    status[StatusEncBusy] = enc_busy;
    status[StatusDecBusy] = dec_busy;
    status[StatusCfgOk]   = cfg_ok;
    status[StatusFmtHold] = fmt_wait || fmt_hold;
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [IrqEvents-1:0] events;

  always_comb begin
    events                    = '0;
    events[IrqEncDone]        = ctl.enc_frame_done;
    events[IrqDecDone]        = ctl.dec_frame_done;
    events[IrqInDrop]         = ctl.in_drop;
    events[IrqLineShort]      = ctl.line_short;
    events[IrqLineLong]       = ctl.line_long;
    events[IrqSofEarly]       = ctl.sof_early;
    events[IrqCfgRefused]     = ctl.cfg_refused || commit_refused;
    events[IrqPartialRefused] = ctl.partial_refused;
    events[IrqAxiWrErr]       = ctl.axi_wr_err;
    events[IrqAxiRdErr]       = ctl.axi_rd_err;
    events[IrqParseOverrun]   = ctl.parse_overrun;
    events[IrqDecWait]        = ctl.dec_wait;
    events[IrqBpUnsupported]  = ctl.bp_unsupported;
  end

  // A new event wins over a W1C clear of the same bit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | events;
    end
  end

  assign irq = rst_n && |(irq_status & irq_enable);

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [ERROR_COUNT_W-1:0] wr_errors;
  logic [ERROR_COUNT_W-1:0] rd_errors;
  logic [ERROR_COUNT_W-1:0] wr_errors_next;
  logic [ERROR_COUNT_W-1:0] rd_errors_next;
  logic [             31:0] errors_next;
  logic [             31:0] clear_mask;

  assign wr_errors_next = wr_errors + ERROR_COUNT_W'(ctl.axi_wr_err && wr_errors != '1);
  assign rd_errors_next = rd_errors + ERROR_COUNT_W'(ctl.axi_rd_err && rd_errors != '1);
  assign clear_mask = {
    {8{errors_clear[3]}}, {8{errors_clear[2]}}, {8{errors_clear[1]}}, {8{errors_clear[0]}}
  };
  // A clear wins over an increment in the same clock.
  assign errors_next = {rd_errors_next, wr_errors_next} & ~clear_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enc_frames <= '0;
      dec_frames <= '0;
      wr_errors  <= '0;
      rd_errors  <= '0;
    end else begin
      enc_frames <= enc_frames + 32'(ctl.enc_frame_done);
      dec_frames <= dec_frames + 32'(ctl.dec_frame_done);
      {rd_errors, wr_errors} <= errors_next;
    end
  end

  assign axi_errors = {rd_errors, wr_errors};

endmodule
