rtl/sch_pkg.sv
rtl/sch_cand_if.sv
rtl/sch_cfg_if.sv
rtl/sch_code_if.sv
rtl/sch_rec_if.sv
rtl/sch_ram_sp.sv
rtl/sch_decide.sv
rtl/chk/sch_hs_chk.sv
rtl/chk/sch_ram_sp_chk.sv
rtl/chk/sch_decide_chk.sv
rtl/chk/sch_decide_bind.sv
dv/unit/decide/sch_decide_tb.sv
