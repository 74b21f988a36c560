rtl/sch_pkg.sv
rtl/sch_axi_if.sv
rtl/sch_wr_if.sv
rtl/sch_fifo.sv
rtl/sch_fm_agent_burst.sv
rtl/sch_fm_agent_wr.sv
rtl/chk/sch_hs_chk.sv
rtl/chk/sch_fifo_chk.sv
dv/unit/fm_agent_wr/sch_fm_agent_wr_tb.sv
