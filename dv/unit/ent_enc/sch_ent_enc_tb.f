rtl/sch_pkg.sv
rtl/sch_cfg_if.sv
rtl/sch_code_if.sv
rtl/sch_step_if.sv
rtl/sch_ent_enc.sv
rtl/chk/sch_hs_chk.sv
rtl/chk/sch_ent_enc_chk.sv
rtl/chk/sch_ent_enc_bind.sv
dv/unit/ent_enc/sch_ent_enc_tb.sv
