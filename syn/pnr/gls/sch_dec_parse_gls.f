rtl/sch_pkg.sv
rtl/sch_pred_pkg.sv
rtl/sch_xform_pkg.sv
rtl/sch_rd_if.sv
rtl/sch_cfg_if.sv
rtl/sch_ctl_if.sv
rtl/sch_pix_if.sv
rtl/sch_rec_if.sv
rtl/sch_axis_if.sv
-f rtl/sch_lib.f
rtl/sch_dec_parse_pkg.sv
rtl/sch_dblk_if.sv
syn/pnr/gls/sch_dec_parse.sv
rtl/sch_dec_recon_pkg.sv
rtl/sch_dec_recon_above.sv
rtl/sch_dec_recon_prep.sv
rtl/sch_dec_recon_wave.sv
rtl/sch_dec_recon.sv
rtl/sch_dec_out.sv
rtl/chk/sch_hs_chk.sv
rtl/chk/sch_fifo_chk.sv
rtl/chk/sch_ram_sp_chk.sv
rtl/chk/sch_dec_recon_chk.sv
rtl/chk/sch_dec_recon_above_chk.sv
rtl/chk/sch_dec_recon_bind.sv
rtl/chk/sch_dec_out_chk.sv
rtl/chk/sch_dec_out_bind.sv
dv/unit/dec_parse/sch_dec_parse_tb.sv
dv/model/sch_model.cpp
dv/unit/dec_parse/sch_dec_parse_dpi.cpp
