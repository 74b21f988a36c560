rtl/sch_pkg.sv
rtl/sch_axis_if.sv
rtl/sch_cfg_if.sv
rtl/sch_ctl_if.sv
rtl/sch_blk_if.sv
rtl/sch_ram_sp.sv
rtl/sch_fifo.sv
rtl/sch_ingest_pkg.sv
rtl/sch_ingest_geom.sv
rtl/sch_ingest_frame.sv
rtl/sch_ingest_lbuf.sv
rtl/sch_ingest_blocks.sv
rtl/sch_ingest.sv
rtl/chk/sch_hs_chk.sv
rtl/chk/sch_ram_sp_chk.sv
rtl/chk/sch_fifo_chk.sv
rtl/chk/sch_ingest_chk.sv
rtl/chk/sch_ingest_frame_chk.sv
rtl/chk/sch_ingest_lbuf_chk.sv
rtl/chk/sch_ingest_blocks_chk.sv
rtl/chk/sch_ingest_bind.sv
-f dv/models/models.f
dv/unit/ingest/sch_ingest_tb.sv
