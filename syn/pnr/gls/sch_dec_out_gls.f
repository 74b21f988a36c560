rtl/sch_pkg.sv
rtl/sch_cfg_if.sv
rtl/sch_ctl_if.sv
rtl/sch_pix_if.sv
rtl/sch_axis_if.sv
syn/pnr/gls/sch_dec_out.sv
dv/unit/dec_out/sch_dec_out_tb.sv
