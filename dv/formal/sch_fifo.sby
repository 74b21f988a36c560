# =============================================================================
# sch_fifo.sby : FIFO order, level and progress proofs
# =============================================================================

[tasks]
depth2 pdr
depth3 pdr
depth4 pdr
depth5 pdr
depth8 pdr
depth32 induction

[options]
mode prove
induction: depth 4

[engines]
pdr: abc pdr
induction: smtbmc yices

[script]
depth2: read_slang -G WIDTH=4 -G DEPTH=2 --top sch_fifo_formal sch_fifo.sv sch_fifo_track.sv sch_fifo_formal.sv
depth3: read_slang -G WIDTH=4 -G DEPTH=3 --top sch_fifo_formal sch_fifo.sv sch_fifo_track.sv sch_fifo_formal.sv
depth4: read_slang -G WIDTH=4 -G DEPTH=4 --top sch_fifo_formal sch_fifo.sv sch_fifo_track.sv sch_fifo_formal.sv
depth5: read_slang -G WIDTH=4 -G DEPTH=5 --top sch_fifo_formal sch_fifo.sv sch_fifo_track.sv sch_fifo_formal.sv
depth8: read_slang -G WIDTH=4 -G DEPTH=8 --top sch_fifo_formal sch_fifo.sv sch_fifo_track.sv sch_fifo_formal.sv
depth32: read_slang -G WIDTH=4 -G DEPTH=32 --top sch_fifo_formal sch_fifo.sv sch_fifo_track.sv sch_fifo_formal.sv
prep -top sch_fifo_formal

[files]
../../rtl/sch_fifo.sv
../../rtl/chk/sch_fifo_track.sv
sch_fifo_formal.sv
