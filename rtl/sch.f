rtl/sch_pkg.sv
rtl/sch_ram_sp.sv
rtl/sch_fifo.sv
rtl/sch_axis_if.sv
rtl/sch_axi_if.sv
rtl/sch_apb_if.sv
rtl/sch_cfg_if.sv
rtl/sch_ctl_if.sv
rtl/sch_blk_if.sv
rtl/sch_cand_if.sv
rtl/sch_code_if.sv
rtl/sch_rec_if.sv
rtl/sch_step_if.sv
rtl/sch_wr_if.sv
rtl/sch_rd_if.sv
rtl/sch_dblk_if.sv
rtl/sch_pix_if.sv
