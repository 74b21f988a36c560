rtl/sch_pkg.sv
rtl/sch_axi_if.sv
rtl/sch_cfg_if.sv
rtl/sch_ctl_if.sv
rtl/sch_wr_if.sv
rtl/sch_rd_if.sv
rtl/sch_fifo.sv
rtl/sch_fm_agent_rows.sv
rtl/sch_fm_agent_burst.sv
rtl/sch_fm_agent_wr.sv
rtl/sch_fm_agent_rd.sv
rtl/sch_fm_agent.sv
rtl/chk/sch_hs_chk.sv
rtl/chk/sch_fifo_chk.sv
rtl/chk/sch_fm_agent_chk.sv
rtl/chk/sch_fm_agent_bind.sv
dv/unit/fm_agent/sch_fm_agent_tb.sv
