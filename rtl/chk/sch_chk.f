rtl/chk/sch_hs_chk.sv
rtl/chk/sch_ram_sp_chk.sv
rtl/chk/sch_fifo_chk.sv
rtl/chk/sch_skid_chk.sv
rtl/chk/sch_cand_hold_chk.sv
rtl/chk/sch_fifo_track.sv
rtl/chk/sch_fifo_order_chk.sv
rtl/chk/sch_dec_out_chk.sv
rtl/chk/sch_dec_parse_chk.sv
rtl/chk/sch_dec_parse_step_chk.sv
rtl/chk/sch_dec_parse_window_chk.sv
rtl/chk/sch_dec_parse_rate_chk.sv
rtl/chk/sch_dec_parse_ctx_chk.sv
rtl/chk/sch_dec_recon_chk.sv
rtl/chk/sch_dec_recon_above_chk.sv
rtl/chk/sch_dec_recon_wave_chk.sv
rtl/chk/sch_decide_chk.sv
rtl/chk/sch_ev_dpcm_chk.sv
rtl/chk/sch_ent_enc_chk.sv
rtl/chk/sch_ev_mp_chk.sv
rtl/chk/sch_enc_nbr_chk.sv
rtl/chk/sch_ev_xform_chk.sv
rtl/chk/sch_ev_bp_chk.sv
rtl/chk/sch_fm_agent_chk.sv
rtl/chk/sch_fm_agent_order_chk.sv
rtl/chk/sch_ingest_blocks_chk.sv
rtl/chk/sch_ingest_chk.sv
rtl/chk/sch_ingest_frame_chk.sv
rtl/chk/sch_ingest_lbuf_chk.sv
rtl/chk/sch_regs_chk.sv
rtl/chk/sch_mux_chk.sv
rtl/chk/sch_mux_comb_chk.sv
rtl/chk/sch_mux_window_chk.sv
rtl/chk/sch_mux_context_chk.sv
rtl/chk/sch_mux_zero_order_chk.sv
rtl/chk/sch_dec_out_bind.sv
rtl/chk/sch_dec_parse_bind.sv
rtl/chk/sch_dec_recon_bind.sv
rtl/chk/sch_dec_recon_wave_bind.sv
rtl/chk/sch_decide_bind.sv
rtl/chk/sch_ev_dpcm_bind.sv
rtl/chk/sch_ent_enc_bind.sv
rtl/chk/sch_ev_mp_bind.sv
rtl/chk/sch_enc_nbr_bind.sv
rtl/chk/sch_ev_xform_bind.sv
rtl/chk/sch_ev_bp_bind.sv
rtl/chk/sch_skid_bind.sv
rtl/chk/sch_cand_hold_bind.sv
rtl/chk/sch_fm_agent_bind.sv
rtl/chk/sch_ingest_bind.sv
rtl/chk/sch_regs_bind.sv
rtl/chk/sch_mux_bind.sv
rtl/chk/sch_fifo_order_bind.sv
rtl/chk/sch_fm_agent_order_bind.sv
rtl/chk/sch_mux_zero_order_bind.sv
rtl/chk/sch_top_cover.sv
rtl/chk/sch_top_cover_bind.sv
