-f dv/unit/fm_agent/sch_fm_agent_tb.f
-f dv/formal/sch_fifo_order.f
rtl/chk/sch_fm_agent_order_chk.sv
rtl/chk/sch_fm_agent_order_bind.sv
