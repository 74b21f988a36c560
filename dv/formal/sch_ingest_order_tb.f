-f dv/unit/ingest/sch_ingest_tb.f
-f dv/formal/sch_fifo_order.f
