// =============================================================================
// sch_ingest_frame.sv : input framing, repair and frame start
// =============================================================================

module sch_ingest_frame
  import sch_pkg::*;
  import sch_ingest_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
           sch_axis_if.dst                 s_axis,
           sch_ctl_if.ingest               ctl,
    input  logic                           partial,
    input  sch_ingest_raster_t             raster,
    input  logic                           reader_busy,
    input  logic                           stall,
    output logic                           geom_load,
    output logic                           frame_start,
    output logic                           beat_valid,
    output logic               [BeatW-1:0] beat_data
);

  typedef enum logic [2:0] {
    Idle,
    Refused,
    Run,
    Cut,
    CutLast,
    Pad,
    Fill
  } state_e;

  state_e                  state;
  state_e                  state_next;

  // beat register
  logic                    held_valid;
  logic   [     BeatW-1:0] held_data;
  logic                    held_sof;
  logic                    held_eol;
  logic                    held_pop;

  // position in the frame
  logic   [ LineBeatW-1:0] beat_count;
  logic   [ LineBeatW-1:0] beat_count_next;
  logic   [LineCountW-1:0] line_count;
  logic   [LineCountW-1:0] line_count_next;
  logic                    line_end;
  logic                    frame_end;

  logic   [      RgbW-1:0] pad_pixel;
  logic                    pad_load;
  logic                    cut_reported;
  logic                    cfg_ok_taken;
  logic                    partial_ok_taken;
  logic                    refuse_config;
  logic                    refuse_partial;

  logic                    idle_like;
  logic                    starting;
  logic                    frame_ending;
  logic                    port_sof;
  logic                    sof_ok;
  logic                    data_ok;
  logic                    tready;
  logic                    take;

  // events before their output register
  logic                    drop_now;
  logic                    short_now;
  logic                    long_now;
  logic                    early_now;

  // ===========================================================================
  // Frame start checks
  // ===========================================================================

  // The shadows show the new set from the clock after the take, when the SOF
  // beat sits in the beat register. The two OK flags are the ones sampled at
  // the take, because they describe the registers being shadowed.
  assign refuse_config = !cfg_ok_taken;
  assign refuse_partial = cfg_ok_taken && partial && !partial_ok_taken;

  assign idle_like = state == Idle || state == Refused;
  assign starting = idle_like && held_valid && held_sof;
  assign geom_load = starting;

  // A line is at least two beats. The SOF beat never ends one, and the
  // geometry loaded on that beat is ready for the next.
  assign line_end = !starting && beat_count == raster.line_beats_last;
  assign frame_end = line_end && line_count == raster.lines_last;

  // ===========================================================================
  // Framing state machine
  // ===========================================================================

  always_comb begin
    state_next      = state;
    beat_count_next = beat_count;
    line_count_next = line_count;
    held_pop        = 1'b0;
    beat_valid      = 1'b0;
    beat_data       = held_data;
    frame_start     = 1'b0;
    pad_load        = 1'b0;
    drop_now        = 1'b0;
    short_now       = 1'b0;
    long_now        = 1'b0;
    early_now       = 1'b0;

    unique case (state)
      Idle, Refused: begin
        if (held_valid && !held_sof) begin
          held_pop = 1'b1;
          drop_now = state == Idle;
        end else if (held_valid && (refuse_config || refuse_partial)) begin
          held_pop   = 1'b1;
          state_next = Refused;
        end else if (held_valid && !stall) begin
          held_pop        = 1'b1;
          beat_valid      = 1'b1;
          frame_start     = 1'b1;
          beat_count_next = LineBeatW'(1);
          line_count_next = '0;
          if (held_eol) begin
            short_now  = 1'b1;
            pad_load   = 1'b1;
            state_next = Pad;
          end else begin
            state_next = Run;
          end
        end
      end

      Run: begin
        if (held_valid && !stall) begin
          held_pop   = 1'b1;
          beat_valid = 1'b1;
          if (line_end) begin
            beat_count_next = '0;
            line_count_next = line_count + 1'b1;
            if (frame_end) begin
              state_next = held_eol ? Idle : CutLast;
            end else if (!held_eol) begin
              state_next = Cut;
            end
          end else begin
            beat_count_next = beat_count + 1'b1;
            if (held_eol) begin
              short_now  = 1'b1;
              pad_load   = 1'b1;
              state_next = Pad;
            end
          end
        end else if (!held_valid && port_sof) begin
          early_now  = 1'b1;
          state_next = Fill;
        end
      end

      Cut: begin
        if (held_valid) begin
          held_pop = 1'b1;
          long_now = !cut_reported;
          if (held_eol) begin
            state_next = Run;
          end
        end else if (port_sof) begin
          early_now  = 1'b1;
          state_next = Fill;
        end
      end

      // The frame is complete, but its last line runs on to its EOL, so the
      // rest of that line is cut as a long line. An SOF ends the cut.
      CutLast: begin
        if (held_valid) begin
          held_pop = 1'b1;
          long_now = !cut_reported;
          if (held_eol) begin
            state_next = Idle;
          end
        end else if (port_sof) begin
          state_next = Idle;
        end
      end

      Pad, Fill: begin
        if (!stall) begin
          beat_valid = 1'b1;
          beat_data  = (state == Pad) ? {PixelsPerBeat{pad_pixel}} : '0;
          if (line_end) begin
            beat_count_next = '0;
            line_count_next = line_count + 1'b1;
            if (frame_end) begin
              state_next = Idle;
            end else if (state == Pad) begin
              state_next = Run;
            end
          end else begin
            beat_count_next = beat_count + 1'b1;
          end
        end
      end

      default: state_next = Idle;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= Idle;
      beat_count   <= '0;
      line_count   <= '0;
      cut_reported <= 1'b0;
    end else begin
      state        <= state_next;
      beat_count   <= beat_count_next;
      line_count   <= line_count_next;
      cut_reported <= (state == Cut || state == CutLast) && (cut_reported || held_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (pad_load) begin
      pad_pixel <= held_data[BeatW-1-:RgbW];
    end
  end

  // ===========================================================================
  // Input port and beat register
  // ===========================================================================

  assign port_sof = s_axis.tvalid && s_axis.tuser[TuserSof];

  // the beat register holds the frame's last beat
  assign frame_ending = state == Run && held_valid && frame_end;

  assign sof_ok = ctl.enc_en && ctl.sof_allow && idle_like && !(held_valid && held_sof) &&
      !reader_busy;
  // no input while a short line is padded
  assign data_ok = pad_load ? 1'b0 :
      (idle_like || frame_ending || state == CutLast) ? ctl.enc_en : (state == Run || state == Cut);

  assign tready = rst_n && (!held_valid || held_pop) && (s_axis.tuser[TuserSof] ? sof_ok : data_ok);
  assign take = s_axis.tvalid && tready && s_axis.tuser[TuserSof];

  assign s_axis.tready = tready;
  assign ctl.sof_take = take;
  assign ctl.sof_pending = port_sof && ctl.enc_en;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (s_axis.tvalid && tready) begin
      held_valid <= 1'b1;
    end else if (held_pop) begin
      held_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axis.tvalid && tready) begin
      held_data <= s_axis.tdata;
      held_sof  <= s_axis.tuser[TuserSof];
      held_eol  <= s_axis.tuser[TuserEol];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_ok_taken     <= 1'b0;
      partial_ok_taken <= 1'b0;
    end else if (take) begin
      cfg_ok_taken     <= ctl.cfg_ok;
      partial_ok_taken <= ctl.partial_ok;
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl.in_drop         <= 1'b0;
      ctl.line_short      <= 1'b0;
      ctl.line_long       <= 1'b0;
      ctl.sof_early       <= 1'b0;
      ctl.cfg_refused     <= 1'b0;
      ctl.partial_refused <= 1'b0;
    end else begin
      ctl.in_drop         <= drop_now;
      ctl.line_short      <= short_now;
      ctl.line_long       <= long_now;
      ctl.sof_early       <= early_now;
      ctl.cfg_refused     <= starting && refuse_config;
      ctl.partial_refused <= starting && refuse_partial;
    end
  end

endmodule
