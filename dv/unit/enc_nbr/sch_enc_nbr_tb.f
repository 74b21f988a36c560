rtl/sch_pkg.sv
rtl/sch_pred_pkg.sv
rtl/sch_cfg_if.sv
rtl/sch_blk_if.sv
rtl/sch_nbr_if.sv
rtl/sch_fb_if.sv
rtl/sch_ram_sp.sv
rtl/sch_enc_nbr_pred.sv
rtl/sch_enc_nbr.sv
rtl/chk/sch_hs_chk.sv
rtl/chk/sch_ram_sp_chk.sv
rtl/chk/sch_enc_nbr_chk.sv
rtl/chk/sch_enc_nbr_bind.sv
-f dv/models/models.f
dv/unit/enc_nbr/sch_enc_nbr_tb.sv
dv/unit/enc_nbr/sch_enc_nbr_dpi.cpp
dv/model/sch_model.cpp
