// =============================================================================
// sch_ctl_if.sv : frame control and events between units and registers
// =============================================================================

interface sch_ctl_if ();

  // Encoder frame start
  logic enc_en;
  logic sof_allow;
  logic cfg_ok;
  logic partial_ok;
  logic sof_take;
  logic sof_pending;

  // Ingest events
  logic in_drop;
  logic line_short;
  logic line_long;
  logic sof_early;
  logic cfg_refused;
  logic partial_refused;

  // Frame memory agent events
  logic enc_frame_done;
  logic axi_wr_err;
  logic axi_rd_err;
  logic dec_wait;

  // Decoder frame start and events
  logic dec_start_allow;
  logic dec_frame_start;
  logic parse_overrun;
  logic bp_unsupported;
  logic dec_frame_done;

  modport regs(
      output enc_en,
      output sof_allow,
      output cfg_ok,
      output partial_ok,
      input sof_take,
      input sof_pending,
      input in_drop,
      input line_short,
      input line_long,
      input sof_early,
      input cfg_refused,
      input partial_refused,
      input enc_frame_done,
      input axi_wr_err,
      input axi_rd_err,
      input dec_wait,
      output dec_start_allow,
      input dec_frame_start,
      input parse_overrun,
      input bp_unsupported,
      input dec_frame_done
  );

  modport ingest(
      input enc_en,
      input sof_allow,
      input cfg_ok,
      input partial_ok,
      output sof_take,
      output sof_pending,
      output in_drop,
      output line_short,
      output line_long,
      output sof_early,
      output cfg_refused,
      output partial_refused
  );

  modport agent(output enc_frame_done, output axi_wr_err, output axi_rd_err, output dec_wait);

  modport dparse(input dec_start_allow, output dec_frame_start, output parse_overrun);

  modport drecon(output bp_unsupported);

  modport dout(output dec_frame_done);

endinterface
