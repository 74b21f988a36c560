rtl/sch_pkg.sv
rtl/sch_pred_pkg.sv
rtl/sch_xform_pkg.sv
rtl/sch_cfg_if.sv
rtl/sch_nbr_if.sv
rtl/sch_cand_if.sv
rtl/sch_fifo.sv
rtl/sch_skid.sv
rtl/sch_cand_hold.sv
rtl/sch_ev_xform.sv
rtl/chk/sch_hs_chk.sv
rtl/chk/sch_skid_chk.sv
rtl/chk/sch_ev_xform_chk.sv
rtl/chk/sch_ev_xform_bind.sv
rtl/chk/sch_skid_bind.sv
rtl/chk/sch_fifo_chk.sv
rtl/chk/sch_cand_hold_chk.sv
rtl/chk/sch_cand_hold_bind.sv
dv/unit/ev_xform/sch_ev_xform_tb.sv
