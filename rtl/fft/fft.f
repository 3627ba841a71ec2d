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
