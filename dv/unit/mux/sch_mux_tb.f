rtl/sch_pkg.sv
rtl/sch_cfg_if.sv
rtl/sch_step_if.sv
rtl/sch_wr_if.sv
rtl/sch_fifo.sv
rtl/sch_ram_sp.sv
rtl/sch_mux_pkg.sv
rtl/sch_mux_slots.sv
rtl/sch_mux_funnel.sv
rtl/sch_mux_context.sv
rtl/sch_mux_window.sv
rtl/sch_mux_zero.sv
rtl/sch_mux_comb.sv
rtl/sch_mux.sv
rtl/chk/sch_hs_chk.sv
rtl/chk/sch_fifo_chk.sv
rtl/chk/sch_ram_sp_chk.sv
rtl/chk/sch_mux_chk.sv
rtl/chk/sch_mux_comb_chk.sv
rtl/chk/sch_mux_window_chk.sv
rtl/chk/sch_mux_context_chk.sv
rtl/chk/sch_mux_bind.sv
-f dv/models/models.f
dv/unit/mux/sch_mux_tb_pkg.sv
dv/unit/mux/sch_mux_tb.sv
