rtl/sch_pkg.sv
rtl/sch_apb_if.sv
rtl/sch_cfg_if.sv
rtl/sch_ctl_if.sv
rtl/sch_regs_pkg.sv
syn/pnr/gls/sch_regs.sv
dv/unit/regs/sch_regs_tb.sv
