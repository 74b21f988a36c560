-f dv/unit/fm_agent/sch_fm_agent_tb.f
rtl/chk/sch_fifo_track.sv
rtl/chk/sch_fifo_order_chk.sv
rtl/chk/sch_fifo_order_bind.sv
rtl/chk/sch_fm_agent_order_chk.sv
rtl/chk/sch_fm_agent_order_bind.sv
