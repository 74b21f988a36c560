# =============================================================================
# sch_fm_agent.sby : memory agent interlock and AXI proofs
# =============================================================================

# Each task proves one group of properties of the harness by k-induction.
# The burst addresses are checked only to a depth of 12 clocks on a small
# frame, because the solver stalled on the full-width address product.

[tasks]
rows
outstanding
pages
write_data
read_data
addresses
zero_credit

[options]
~addresses: mode prove
~addresses: depth 6
addresses: mode bmc
addresses: depth 12

[engines]
~addresses: smtbmc yices
addresses: smtbmc bitwuzla

[script]
rows: read_slang -G GROUP=1 --top sch_fm_agent_formal -f sch_fm_agent_formal.f
outstanding: read_slang -G GROUP=2 --top sch_fm_agent_formal -f sch_fm_agent_formal.f
pages: read_slang -G GROUP=3 --top sch_fm_agent_formal -f sch_fm_agent_formal.f
write_data: read_slang -G GROUP=4 --top sch_fm_agent_formal -f sch_fm_agent_formal.f
read_data: read_slang -G GROUP=5 --top sch_fm_agent_formal -f sch_fm_agent_formal.f
addresses: read_slang -G GROUP=6 --top sch_fm_agent_formal -f sch_fm_agent_formal.f
zero_credit: read_slang -G GROUP=7 --top sch_fm_agent_formal -f sch_fm_agent_formal.f
prep -top sch_fm_agent_formal

[files]
../../rtl/sch_pkg.sv
../../rtl/sch_wr_if.sv
../../rtl/sch_rd_if.sv
../../rtl/sch_axi_if.sv
../../rtl/sch_cfg_if.sv
../../rtl/sch_ctl_if.sv
../../rtl/sch_fifo.sv
../../rtl/sch_fm_agent_rows.sv
../../rtl/sch_fm_agent_burst.sv
../../rtl/sch_fm_agent_wr.sv
../../rtl/sch_fm_agent_rd.sv
../../rtl/sch_fm_agent.sv
../../rtl/chk/sch_fifo_track.sv
sch_fm_agent_formal.sv
sch_fm_agent_formal.f
