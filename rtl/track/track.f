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
