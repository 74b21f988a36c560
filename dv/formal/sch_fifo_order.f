rtl/chk/sch_fifo_track.sv
rtl/chk/sch_fifo_order_chk.sv
rtl/chk/sch_fifo_order_bind.sv
