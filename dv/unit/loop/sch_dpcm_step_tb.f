rtl/sch_pkg.sv
rtl/sch_pred_pkg.sv
dv/unit/loop/sch_dpcm_step_tb.sv
