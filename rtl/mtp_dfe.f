pkg/mtp_pkg.sv
pkg/mtp_coef_pkg.sv
cfg/mtp_cfg_reg_pkg.sv
dpd/mtp_dpd_pkg.sv
align/mtp_align_pkg.sv
cfr/mtp_cfr_pkg.sv
common/mtp_fifo.sv
common/mtp_ram_sp.sv
common/mtp_ram_1r1w.sv
common/mtp_sync2.sv
common/mtp_rst_sync.sv
common/mtp_rst_tree.sv
common/mtp_delay.sv
common/mtp_mag.sv
common/mtp_recip.sv
common/mtp_fp_round.sv
common/mtp_fp_add.sv
common/mtp_fp_mul.sv
common/mtp_fp_rsqrt_table.sv
common/mtp_fp_rsqrt.sv
common/mtp_fp_i2f.sv
common/mtp_fp_f2i16.sv
cfg/mtp_cfg_commit.sv
cfg/mtp_cfg_events.sv
cfg/mtp_cfg_banks.sv
cfg/mtp_cfg_adapt.sv
cfg/mtp_cfg_sched.sv
cfg/mtp_cfg.sv
duc/mtp_duc_fir.sv
duc/mtp_duc_nco.sv
duc/mtp_duc_carrier.sv
duc/mtp_duc.sv
cfr/mtp_cfr_marker.sv
cfr/mtp_cfr_peak.sv
cfr/mtp_cfr_queue.sv
cfr/mtp_cfr_generator.sv
cfr/mtp_cfr_pulse_store.sv
cfr/mtp_cfr_stage.sv
cfr/mtp_cfr_clip.sv
cfr/mtp_cfr.sv
dpd/mtp_dpd_hb.sv
dpd/mtp_dpd_branch.sv
dpd/mtp_dpd.sv
out/mtp_out_pkg.sv
out/mtp_out_power.sv
out/mtp_out.sv
obs/mtp_obs_dc.sv
obs/mtp_obs_screen.sv
obs/mtp_obs_power.sv
obs/mtp_obs_ratio.sv
obs/mtp_obs.sv
cap/mtp_cap_arb.sv
cap/mtp_cap_slots.sv
cap/mtp_cap.sv
dma/mtp_dma_burst.sv
dma/mtp_dma_export.sv
dma/mtp_dma_import.sv
dma/mtp_dma.sv
align/mtp_align_reader.sv
align/mtp_align_farrow.sv
align/mtp_align_lane.sv
align/mtp_align_corr.sv
align/mtp_align_power.sv
align/mtp_align_score.sv
align/mtp_align_ctrl.sv
align/mtp_align.sv
adapt/mtp_adapt_basis.sv
adapt/mtp_adapt_gram_lane.sv
adapt/mtp_adapt_gram.sv
adapt/mtp_adapt_norm.sv
adapt/mtp_adapt_solve_mem.sv
adapt/mtp_adapt_solve_mac.sv
adapt/mtp_adapt_solve_setup.sv
adapt/mtp_adapt_solve.sv
adapt/mtp_adapt_nmse.sv
adapt/mtp_adapt.sv
coef/mtp_coef_store.sv
coef/mtp_coef_judge.sv
coef/mtp_coef_damp.sv
coef/mtp_coef_lut.sv
coef/mtp_coef_chains.sv
coef/mtp_coef_ctrl.sv
coef/mtp_coef.sv
top/mtp_lut_wr_merge.sv
top/mtp_chain.sv
top/mtp_dfe.sv
