-f dv/unit/dec_parse/sch_dec_parse_tb.f
-f dv/formal/sch_fifo_order.f
