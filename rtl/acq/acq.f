acq/hm_acq_pkg.sv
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
