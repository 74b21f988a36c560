-f dv/unit/mux/sch_mux_tb.f
-f dv/formal/sch_fifo_order.f
