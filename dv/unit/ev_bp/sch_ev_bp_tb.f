rtl/sch_pkg.sv
rtl/sch_pred_pkg.sv
rtl/sch_cfg_if.sv
rtl/sch_nbr_if.sv
rtl/sch_cand_if.sv
rtl/sch_cand_hold.sv
rtl/sch_ev_bp.sv
rtl/chk/sch_hs_chk.sv
rtl/chk/sch_ev_bp_chk.sv
rtl/chk/sch_ev_bp_bind.sv
rtl/chk/sch_cand_hold_chk.sv
rtl/chk/sch_cand_hold_bind.sv
dv/unit/ev_bp/sch_ev_bp_tb.sv
dv/unit/ev_bp/sch_ev_bp_model.cpp
dv/model/sch_model.cpp
