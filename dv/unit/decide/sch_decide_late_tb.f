rtl/sch_pkg.sv
rtl/sch_pred_pkg.sv
rtl/sch_fifo.sv
rtl/sch_cand_if.sv
rtl/sch_cfg_if.sv
rtl/sch_code_if.sv
rtl/sch_rec_if.sv
rtl/sch_loop_if.sv
rtl/sch_fb_if.sv
rtl/sch_decide.sv
rtl/chk/sch_hs_chk.sv
rtl/chk/sch_fifo_chk.sv
rtl/chk/sch_decide_chk.sv
rtl/chk/sch_decide_bind.sv
dv/unit/loop/sch_loop_tb_pkg.sv
dv/unit/decide/sch_decide_late_tb.sv
dv/unit/loop/sch_loop_tb.cpp
dv/model/sch_model.cpp
