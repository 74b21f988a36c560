rtl/sch_pkg.sv
rtl/sch_apb_if.sv
rtl/sch_cfg_if.sv
rtl/sch_ctl_if.sv
rtl/sch_regs_pkg.sv
rtl/sch_regs_apb.sv
rtl/sch_regs_cfg.sv
rtl/sch_regs_ctl.sv
rtl/sch_regs.sv
rtl/chk/sch_regs_chk.sv
rtl/chk/sch_regs_bind.sv
dv/unit/regs/sch_regs_tb.sv
