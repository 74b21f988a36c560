rtl/sch_pkg.sv
rtl/sch_cfg_if.sv
rtl/sch_blk_if.sv
rtl/sch_cand_if.sv
rtl/sch_fifo.sv
rtl/sch_skid.sv
rtl/sch_cand_hold.sv
rtl/sch_ev_mp.sv
rtl/chk/sch_hs_chk.sv
rtl/chk/sch_skid_chk.sv
rtl/chk/sch_ev_mp_chk.sv
rtl/chk/sch_ev_mp_bind.sv
rtl/chk/sch_skid_bind.sv
rtl/chk/sch_fifo_chk.sv
rtl/chk/sch_cand_hold_chk.sv
rtl/chk/sch_cand_hold_bind.sv
dv/unit/ev_mp/sch_ev_mp_tb.sv
