-f rtl/sch_lib.f
rtl/chk/sch_hs_chk.sv
rtl/chk/sch_ram_sp_chk.sv
rtl/chk/sch_fifo_chk.sv
-f dv/models/models.f
dv/unit/fifo/sch_fifo_tb.sv
