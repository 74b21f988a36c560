-f dv/unit/dec_out/sch_dec_out_tb.f
-f dv/formal/sch_fifo_order.f
