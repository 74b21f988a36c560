-f dv/unit/fifo/sch_fifo_tb.f
-f dv/formal/sch_fifo_order.f
