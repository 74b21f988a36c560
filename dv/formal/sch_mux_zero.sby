# =============================================================================
# sch_mux_zero.sby : zero queue order and chunking proofs
# =============================================================================

[tasks]
depth2
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang -G DEPTH=2 --top sch_mux_zero_formal sch_pkg.sv sch_mux_pkg.sv sch_ram_sp.sv sch_mux_zero.sv sch_fifo_track.sv sch_mux_zero_formal.sv
depth4: read_slang -G DEPTH=4 --top sch_mux_zero_formal sch_pkg.sv sch_mux_pkg.sv sch_ram_sp.sv sch_mux_zero.sv sch_fifo_track.sv sch_mux_zero_formal.sv
prep -top sch_mux_zero_formal

[files]
../../rtl/sch_pkg.sv
../../rtl/sch_mux_pkg.sv
../../rtl/sch_ram_sp.sv
../../rtl/sch_mux_zero.sv
../../rtl/chk/sch_fifo_track.sv
sch_mux_zero_formal.sv
