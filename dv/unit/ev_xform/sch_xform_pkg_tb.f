rtl/sch_pkg.sv
rtl/sch_pred_pkg.sv
rtl/sch_xform_pkg.sv
dv/unit/ev_xform/sch_xform_pkg_tb.sv
