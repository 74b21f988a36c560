-f rtl/sch_lib.f
-f rtl/chk/sch_chk.f
-f dv/models/models.f
dv/unit/ram/sch_ram_sp_tb.sv
