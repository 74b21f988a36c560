rtl/sch_pkg.sv
rtl/sch_pred_pkg.sv
rtl/sch_xform_pkg.sv
rtl/sch_dec_parse_pkg.sv
rtl/sch_dec_recon_pkg.sv
dv/unit/dec_recon/sch_dec_recon_sample_tb.sv
