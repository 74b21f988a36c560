rtl/sch_pkg.sv
rtl/sch_cfg_if.sv
rtl/sch_ctl_if.sv
rtl/sch_pix_if.sv
rtl/sch_axis_if.sv
-f rtl/sch_lib.f
-f dv/models/models.f
rtl/sch_dec_out.sv
rtl/chk/sch_hs_chk.sv
rtl/chk/sch_fifo_chk.sv
rtl/chk/sch_ram_sp_chk.sv
rtl/chk/sch_dec_out_chk.sv
rtl/chk/sch_dec_out_bind.sv
dv/unit/dec_out/sch_dec_out_tb.sv
