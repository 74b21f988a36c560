rtl/chk/sch_hs_chk.sv
rtl/chk/sch_ram_sp_chk.sv
rtl/chk/sch_fifo_chk.sv
