-f dv/unit/mux/sch_mux_tb.f
-f dv/formal/sch_fifo_order.f
rtl/chk/sch_mux_zero_order_chk.sv
rtl/chk/sch_mux_zero_order_bind.sv
