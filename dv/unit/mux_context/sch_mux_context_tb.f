-f rtl/sch_lib.f
rtl/sch_pkg.sv
rtl/sch_mux_pkg.sv
rtl/sch_mux_context.sv
rtl/chk/sch_ram_sp_chk.sv
rtl/chk/sch_mux_context_chk.sv
-f dv/models/models.f
dv/unit/mux_context/sch_mux_context_bind.sv
dv/unit/mux_context/sch_mux_context_tb.sv
