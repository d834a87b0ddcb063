rtl/cdm_pkg.sv
rtl/common/cdm_ram_sp.sv
rtl/common/cdm_ram_1r1w.sv
rtl/common/cdm_fifo.sv
rtl/common/cdm_cordic.sv
rtl/common/cdm_recip_pkg.sv
rtl/common/cdm_recip.sv
rtl/ctrl/cdm_ctrl_pkg.sv
rtl/ctrl/cdm_ctrl_apb.sv
rtl/ctrl/cdm_ctrl_regs.sv
rtl/ctrl/cdm_ctrl_pos.sv
rtl/ctrl/cdm_ctrl_lock.sv
rtl/ctrl/cdm_ctrl_irq.sv
rtl/ctrl/cdm_ctrl_stats.sv
rtl/ctrl/cdm_ctrl_gain.sv
rtl/ctrl/cdm_ctrl.sv
rtl/fe/cdm_fe_coef_pkg.sv
rtl/fe/cdm_fe_pkg.sv
rtl/fe/cdm_fe_dc.sv
rtl/fe/cdm_fe_mix.sv
rtl/fe/cdm_fe_halfband.sv
rtl/fe/cdm_fe_farrow.sv
rtl/fe/cdm_fe_chanfilt.sv
rtl/fe/cdm_fe_gain.sv
rtl/fe/cdm_fe_nco.sv
rtl/fe/cdm_fe_agc.sv
rtl/fe/cdm_fe.sv
rtl/acq/cdm_acq_pkg.sv
rtl/acq/cdm_acq_log2.sv
rtl/acq/cdm_acq_corr.sv
rtl/acq/cdm_acq_hyp.sv
rtl/acq/cdm_acq_read.sv
rtl/acq/cdm_acq_int.sv
rtl/acq/cdm_acq.sv
rtl/trk/cdm_trk_pkg.sv
rtl/trk/cdm_trk_dop_pkg.sv
rtl/trk/cdm_trk_win.sv
rtl/trk/cdm_trk_rot.sv
rtl/trk/cdm_trk_err.sv
rtl/trk/cdm_trk_signal.sv
rtl/trk/cdm_trk_centroid.sv
rtl/trk/cdm_trk_read.sv
rtl/trk/cdm_trk_anchor.sv
rtl/trk/cdm_trk_scan.sv
rtl/trk/cdm_trk_profile.sv
rtl/trk/cdm_trk_loop.sv
rtl/trk/cdm_trk_reacquire.sv
rtl/trk/cdm_trk_dop.sv
rtl/trk/cdm_trk.sv
rtl/fft/cdm_fft_pkg.sv
rtl/fft/cdm_fft_twiddle_rom.sv
rtl/fft/cdm_fft_twiddle.sv
rtl/fft/cdm_fft_butterfly.sv
rtl/fft/cdm_fft_engine.sv
rtl/fft/cdm_fft_readout.sv
rtl/fft/cdm_fft_ir.sv
rtl/fft/cdm_fft.sv
rtl/chest/cdm_chest_pkg.sv
rtl/chest/cdm_chest_coef.sv
rtl/chest/cdm_chest_phase.sv
rtl/chest/cdm_chest_extent.sv
rtl/chest/cdm_chest_turn.sv
rtl/chest/cdm_chest_input.sv
rtl/chest/cdm_chest_freq.sv
rtl/chest/cdm_chest.sv
rtl/eqm/cdm_eqm_pkg.sv
rtl/eqm/cdm_eqm_log_pkg.sv
rtl/eqm/cdm_eqm_bias_pkg.sv
rtl/eqm/cdm_eqm_csi.sv
rtl/eqm/cdm_eqm_hold.sv
rtl/eqm/cdm_eqm_stamp.sv
rtl/eqm/cdm_eqm_log.sv
rtl/eqm/cdm_eqm_db.sv
rtl/eqm/cdm_eqm_bias.sv
rtl/eqm/cdm_eqm_bank.sv
rtl/eqm/cdm_eqm_class.sv
rtl/eqm/cdm_eqm_mer.sv
rtl/eqm/cdm_eqm_carrier.sv
rtl/eqm/cdm_eqm_capture.sv
rtl/eqm/cdm_eqm.sv
-f rtl/tps/files.f
rtl/sdm/cdm_sdm_pkg.sv
rtl/sdm/cdm_sdm_tables.sv
rtl/sdm/cdm_sdm_symbol.sv
rtl/sdm/cdm_sdm_demap.sv
rtl/sdm/cdm_sdm_depuncture.sv
rtl/sdm/cdm_sdm.sv
rtl/vit/cdm_vit_pkg.sv
rtl/vit/cdm_vit_acs.sv
rtl/vit/cdm_vit_traceback.sv
rtl/vit/cdm_vit_reencode.sv
rtl/vit/cdm_vit.sv
rtl/outer/cdm_outer_pkg.sv
rtl/outer/cdm_outer_sync.sv
rtl/outer/cdm_outer_forney.sv
rtl/outer/cdm_outer_rs_syn.sv
rtl/outer/cdm_outer_rs_kes.sv
rtl/outer/cdm_outer_rs_chien.sv
rtl/outer/cdm_outer_descr.sv
rtl/outer/cdm_outer_pfifo.sv
rtl/outer/cdm_outer.sv
rtl/cdm_demod.sv
