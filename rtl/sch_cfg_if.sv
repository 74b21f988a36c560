// =============================================================================
// sch_cfg_if.sv : configuration set seen by one direction
// =============================================================================

interface sch_cfg_if
  import sch_pkg::*;
();

  sch_fmt_t                                   fmt;
  sch_win_t                                   win;
  sch_qpt_t [QpTableEntries-1:0]              qpt;
  logic     [ LambdaEntries-1:0][LambdaW-1:0] lambda;

  modport src(output fmt, output win, output qpt, output lambda);
  modport dst(input fmt, input win, input qpt, input lambda);

endinterface
