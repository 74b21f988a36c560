-f rtl/sch_lib.f
-f rtl/chk/sch_chk.f
-f dv/models/models.f
dv/unit/fifo/sch_fifo_tb.sv
