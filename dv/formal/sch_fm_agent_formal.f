sch_pkg.sv
sch_wr_if.sv
sch_rd_if.sv
sch_axi_if.sv
sch_cfg_if.sv
sch_ctl_if.sv
sch_fifo.sv
sch_fm_agent_rows.sv
sch_fm_agent_burst.sv
sch_fm_agent_wr.sv
sch_fm_agent_rd.sv
sch_fm_agent.sv
sch_fifo_track.sv
sch_fm_agent_formal.sv
