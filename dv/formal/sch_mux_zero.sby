# =============================================================================
# sch_mux_zero.sby : zero queue order and chunking proofs
# =============================================================================

# Every task proves all properties by k-induction. The RAM array is read as
# flops, so that the helper invariants can name its words. DEPTH 64 is the
# deepest queue that the RAM wrapper keeps in flops.

[tasks]
depth2
depth4
depth64

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
depth2: read_slang --no-implicit-memories -G DEPTH=2 --top sch_mux_zero_formal sch_pkg.sv sch_mux_pkg.sv sch_ram_sp.sv sch_mux_zero.sv sch_fifo_track.sv sch_mux_zero_formal.sv
depth4: read_slang --no-implicit-memories -G DEPTH=4 --top sch_mux_zero_formal sch_pkg.sv sch_mux_pkg.sv sch_ram_sp.sv sch_mux_zero.sv sch_fifo_track.sv sch_mux_zero_formal.sv
depth64: read_slang --no-implicit-memories -G DEPTH=64 --top sch_mux_zero_formal sch_pkg.sv sch_mux_pkg.sv sch_ram_sp.sv sch_mux_zero.sv sch_fifo_track.sv sch_mux_zero_formal.sv
prep -top sch_mux_zero_formal

[files]
../../rtl/sch_pkg.sv
../../rtl/sch_mux_pkg.sv
../../rtl/sch_ram_sp.sv
../../rtl/sch_mux_zero.sv
../../rtl/chk/sch_fifo_track.sv
sch_mux_zero_formal.sv
