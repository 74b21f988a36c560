rtl/sch_pkg.sv
rtl/sch_pred_pkg.sv
rtl/sch_xform_pkg.sv
rtl/sch_ram_sp.sv
rtl/sch_cfg_if.sv
rtl/sch_ctl_if.sv
rtl/sch_dec_parse_pkg.sv
rtl/sch_dblk_if.sv
rtl/sch_pix_if.sv
rtl/sch_rec_if.sv
-f dv/models/models.f
rtl/sch_dec_recon_pkg.sv
rtl/sch_dec_recon_above.sv
rtl/sch_dec_recon_prep.sv
rtl/sch_dec_recon_wave.sv
rtl/sch_dec_recon.sv
rtl/chk/sch_hs_chk.sv
rtl/chk/sch_ram_sp_chk.sv
rtl/chk/sch_dec_recon_chk.sv
rtl/chk/sch_dec_recon_above_chk.sv
rtl/chk/sch_dec_recon_wave_chk.sv
rtl/chk/sch_dec_recon_bind.sv
rtl/chk/sch_dec_recon_wave_bind.sv
dv/unit/dec_recon/sch_dec_recon_tb.sv
dv/unit/dec_recon/sch_dec_recon_tb.cpp
dv/model/sch_model.cpp
