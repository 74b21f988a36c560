// =============================================================================
// sch_regs.sv : configuration registers and frame control
// =============================================================================

module sch_regs
  import sch_pkg::*;
  import sch_regs_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter bit SCH_HAS_BP    = 1'b1
) (
    input  logic            clk,
    input  logic            rst_n,
           sch_apb_if.slave apb,
           sch_cfg_if.src   enc_cfg,
           sch_cfg_if.src   dec_cfg,
           sch_ctl_if.regs  ctl,
    output logic            irq
);

  // ===========================================================================
  // Register file
  // ===========================================================================

  logic                                       enc_en;
  logic                                       dec_en;
  logic     [          DimW-1:0]              frame_w;
  logic     [          DimW-1:0]              frame_h;
  logic     [          DimW-1:0]              slice_w;
  logic     [          DimW-1:0]              slice_h;
  logic                                       depth10;
  logic     [               3:0]              bpp;
  logic     [           QpW-1:0]              qp_init;
  logic     [              31:0]              fm_base;
  sch_win_t                                   win;
  sch_qpt_t [QpTableEntries-1:0]              qpt;
  logic     [ LambdaEntries-1:0][LambdaW-1:0] lambda;
  logic     [     IrqEvents-1:0]              irq_enable;
  logic                                       recompute;
  logic                                       commit_request;
  logic     [     IrqEvents-1:0]              irq_clear;
  logic     [               3:0]              errors_clear;
  logic     [               3:0]              status;
  logic     [     IrqEvents-1:0]              irq_status;
  logic     [              31:0]              enc_frames;
  logic     [              31:0]              dec_frames;
  logic     [              31:0]              axi_errors;

  sch_regs_apb #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT),
      .SCH_HAS_BP   (SCH_HAS_BP)
  ) u_apb (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb           (apb),
      .enc_en        (enc_en),
      .dec_en        (dec_en),
      .frame_w       (frame_w),
      .frame_h       (frame_h),
      .slice_w       (slice_w),
      .slice_h       (slice_h),
      .depth10       (depth10),
      .bpp           (bpp),
      .qp_init       (qp_init),
      .fm_base       (fm_base),
      .win           (win),
      .qpt           (qpt),
      .lambda        (lambda),
      .irq_enable    (irq_enable),
      .recompute     (recompute),
      .commit_request(commit_request),
      .irq_clear     (irq_clear),
      .errors_clear  (errors_clear),
      .status        (status),
      .irq_status    (irq_status),
      .enc_frames    (enc_frames),
      .dec_frames    (dec_frames),
      .axi_errors    (axi_errors)
  );

  // ===========================================================================
  // Derived values and legality
  // ===========================================================================

  sch_fmt_t fmt;
  logic     settled;
  logic     legal;

  assign fmt.frame_w = frame_w;
  assign fmt.frame_h = frame_h;
  assign fmt.slice_w = slice_w;
  assign fmt.slice_h = slice_h;
  assign fmt.depth10 = depth10;
  assign fmt.bpp = bpp;
  assign fmt.qp_init = qp_init;
  assign fmt.fm_base = fm_base;

  sch_regs_cfg #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT)
  ) u_cfg (
      .clk        (clk),
      .rst_n      (rst_n),
      .recompute  (recompute),
      .frame_w    (frame_w),
      .frame_h    (frame_h),
      .slice_w    (slice_w),
      .slice_h    (slice_h),
      .depth10    (depth10),
      .bpp        (bpp),
      .qp_init    (qp_init),
      .win        (win),
      .spr        (fmt.spr),
      .last_w     (fmt.last_w),
      .budget     (fmt.budget),
      .slice_beats(fmt.slice_beats),
      .reserve_f  (fmt.reserve_f),
      .reserve_t  (fmt.reserve_t),
      .settled    (settled),
      .legal      (legal)
  );

  // ===========================================================================
  // Shadows, commit and events
  // ===========================================================================

  sch_regs_ctl u_ctl (
      .clk           (clk),
      .rst_n         (rst_n),
      .enc_en        (enc_en),
      .dec_en        (dec_en),
      .fmt           (fmt),
      .win           (win),
      .qpt           (qpt),
      .lambda        (lambda),
      .irq_enable    (irq_enable),
      .settled       (settled),
      .legal         (legal),
      .recompute     (recompute),
      .commit_request(commit_request),
      .irq_clear     (irq_clear),
      .errors_clear  (errors_clear),
      .enc_cfg       (enc_cfg),
      .dec_cfg       (dec_cfg),
      .ctl           (ctl),
      .status        (status),
      .irq_status    (irq_status),
      .enc_frames    (enc_frames),
      .dec_frames    (dec_frames),
      .axi_errors    (axi_errors),
      .irq           (irq)
  );

endmodule
