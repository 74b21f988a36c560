rtl/sch_ram_sp.sv
rtl/sch_fifo.sv
