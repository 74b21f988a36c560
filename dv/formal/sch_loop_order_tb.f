-f dv/unit/loop/sch_loop_tb.f
-f dv/formal/sch_fifo_order.f
