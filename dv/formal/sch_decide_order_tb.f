-f dv/unit/decide/sch_decide_tb.f
-f dv/formal/sch_fifo_order.f
