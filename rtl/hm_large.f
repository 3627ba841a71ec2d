// Haramosh-OFDMRX, large build
pkg/hm_pkg.sv
common/hm_ram_sp.sv
common/hm_ram_1r1w.sv
common/hm_reset_sync.sv
common/hm_fifo.sv
common/hm_skid.sv
common/hm_delay.sv
common/hm_valid_delay.sv
common/hm_mult.sv
common/hm_cmult.sv
common/hm_twiddle_mult.sv
common/hm_cordic_step.sv
common/hm_cordic_core.sv
common/hm_cordic.sv
common/hm_vector_fit.sv
common/hm_normalize.sv
common/hm_recip_seed.sv
common/hm_recip_step.sv
common/hm_recip_round.sv
common/hm_recip.sv
common/hm_divider.sv
common/hm_radix4_step.sv
ctrl/hm_ctrl_pkg.sv
ctrl/hm_ctrl_validate.sv
ctrl/hm_ctrl_regs.sv
ctrl/hm_ctrl_slots.sv
ctrl/hm_ctrl_seq.sv
ctrl/hm_ctrl_stats.sv
ctrl/hm_ctrl_drops.sv
ctrl/hm_ctrl.sv
chest/hm_chest_pkg.sv
chest/hm_chest_phasor.sv
chest/hm_chest_noise.sv
chest/hm_chest_coherence.sv
chest/hm_chest_ramp.sv
chest/hm_chest_unramp.sv
chest/hm_chest_restore.sv
chest/hm_chest_smooth.sv
chest/hm_chest_rotation.sv
chest/hm_chest_check.sv
chest/hm_chest_store.sv
chest/hm_chest.sv
ingress/hm_ingress_agc.sv
ingress/hm_ingress_cond.sv
ingress/hm_ingress.sv
detect/hm_detect_pkg.sv
detect/hm_detect_lag.sv
detect/hm_detect_window.sv
detect/hm_detect_metric.sv
detect/hm_detect_plateau.sv
detect/hm_detect.sv
acq/hm_acq_pkg.sv
common/hm_twiddle_rom.sv
acq/hm_acq_twiddle.sv
acq/hm_acq_wide_mult.sv
acq/hm_acq_capture.sv
acq/hm_acq_energy.sv
acq/hm_acq_sdf_stage.sv
acq/hm_acq_sdf.sv
acq/hm_acq_lanes.sv
acq/hm_acq_metric.sv
acq/hm_acq_peak.sv
acq/hm_acq_schedule.sv
acq/hm_acq_window.sv
acq/hm_acq_norm.sv
acq/hm_acq_engine.sv
acq/hm_acq_ring.sv
acq/hm_acq.sv
fine/hm_fine_divider.sv
fine/hm_fine.sv
nco/hm_nco_sine_rom.sv
nco/hm_nco.sv
fft/hm_fft_twiddle.sv
fft/hm_fft_delay.sv
fft/hm_fft_position.sv
fft/hm_fft_stage.sv
fft/hm_fft_core.sv
fft/hm_fft_drops.sv
fft/hm_fft_cancel.sv
fft/hm_fft_sched_replay.sv
fft/hm_fft_sched.sv
fft/hm_fft.sv
eq/hm_eq_weights.sv
eq/hm_eq_intake.sv
eq/hm_eq_combine.sv
eq/hm_eq_pilots.sv
eq/hm_eq_cuts.sv
eq/hm_eq_slots.sv
eq/hm_eq_issue.sv
eq/hm_eq_readout.sv
eq/hm_eq.sv
track/hm_track_pkg.sv
track/hm_track_snr.sv
track/hm_track_pair.sv
track/hm_track_slope.sv
track/hm_track_drift.sv
track/hm_track_offset.sv
track/hm_track_phasor.sv
track/hm_track_ramp.sv
track/hm_track_recip.sv
track/hm_track.sv
demap/hm_demap.sv
replay/hm_replay_pkg.sv
replay/hm_replay_alloc.sv
replay/hm_replay_writer.sv
replay/hm_replay_reader.sv
replay/hm_replay.sv
top/hm_top.sv
