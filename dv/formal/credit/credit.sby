[options]
mode prove
timeout 480
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang hm_pkg.sv hm_mult.sv hm_divider.sv hm_fifo.sv hm_delay.sv hm_valid_delay.sv hm_fft_sched_replay.sv hm_fft_sched.sv hm_eq_slots.sv hm_credit_formal.sv --top hm_credit_formal
prep -top hm_credit_formal

[files]
../../../rtl/pkg/hm_pkg.sv
../../../rtl/common/hm_mult.sv
../../../rtl/common/hm_divider.sv
../../../rtl/common/hm_fifo.sv
../../../rtl/common/hm_delay.sv
../../../rtl/common/hm_valid_delay.sv
../../../rtl/fft/hm_fft_sched_replay.sv
../../../rtl/fft/hm_fft_sched.sv
../../../rtl/eq/hm_eq_slots.sv
hm_credit_formal.sv
