rtl/sch_pkg.sv
rtl/sch_pred_pkg.sv
rtl/sch_xform_pkg.sv
rtl/sch_ram_sp.sv
rtl/sch_fifo.sv
rtl/sch_skid.sv
rtl/sch_cand_hold.sv
rtl/sch_axis_if.sv
rtl/sch_axi_if.sv
rtl/sch_apb_if.sv
rtl/sch_cfg_if.sv
rtl/sch_ctl_if.sv
rtl/sch_blk_if.sv
rtl/sch_cand_if.sv
rtl/sch_nbr_if.sv
rtl/sch_fb_if.sv
rtl/sch_loop_if.sv
rtl/sch_code_if.sv
rtl/sch_rec_if.sv
rtl/sch_step_if.sv
rtl/sch_wr_if.sv
rtl/sch_rd_if.sv
rtl/sch_pix_if.sv
rtl/sch_regs_pkg.sv
rtl/sch_regs_apb.sv
rtl/sch_regs_cfg.sv
rtl/sch_regs_ctl.sv
rtl/sch_regs.sv
rtl/sch_ingest_pkg.sv
rtl/sch_ingest_geom.sv
rtl/sch_ingest_frame.sv
rtl/sch_ingest_lbuf.sv
rtl/sch_ingest_blocks.sv
rtl/sch_ingest.sv
rtl/sch_ev_mp.sv
rtl/sch_enc_nbr_pred.sv
rtl/sch_enc_nbr.sv
rtl/sch_ev_xform.sv
rtl/sch_ev_bp.sv
rtl/sch_ev_dpcm.sv
rtl/sch_decide.sv
rtl/sch_ent_enc.sv
rtl/sch_mux_pkg.sv
rtl/sch_mux_slots.sv
rtl/sch_mux_funnel.sv
rtl/sch_mux_context.sv
rtl/sch_mux_window.sv
rtl/sch_mux_comb.sv
rtl/sch_mux_zero.sv
rtl/sch_mux.sv
rtl/sch_fm_agent_rows.sv
rtl/sch_fm_agent_burst.sv
rtl/sch_fm_agent_wr.sv
rtl/sch_fm_agent_rd.sv
rtl/sch_fm_agent.sv
rtl/sch_dec_parse_pkg.sv
rtl/sch_dblk_if.sv
rtl/sch_dec_parse_fetch.sv
rtl/sch_dec_parse_buffer.sv
rtl/sch_dec_parse_seq.sv
rtl/sch_dec_parse_ctx_store.sv
rtl/sch_dec_parse_demux.sv
rtl/sch_dec_parse_step.sv
rtl/sch_dec_parse_header.sv
rtl/sch_dec_parse_group.sv
rtl/sch_dec_parse_rate.sv
rtl/sch_dec_parse.sv
rtl/sch_dec_recon_pkg.sv
rtl/sch_dec_recon_above.sv
rtl/sch_dec_recon_prep.sv
rtl/sch_dec_recon_wave.sv
rtl/sch_dec_recon.sv
rtl/sch_dec_out.sv
rtl/sch_top.sv
