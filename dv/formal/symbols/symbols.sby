[options]
mode prove
timeout 480
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang hm_pkg.sv hm_mult.sv hm_fifo.sv hm_delay.sv hm_valid_delay.sv hm_eq_slots.sv hm_fft_cancel.sv hm_symbols_formal.sv --top hm_symbols_formal
prep -top hm_symbols_formal

[files]
../../../rtl/pkg/hm_pkg.sv
../../../rtl/common/hm_mult.sv
../../../rtl/common/hm_fifo.sv
../../../rtl/common/hm_delay.sv
../../../rtl/common/hm_valid_delay.sv
../../../rtl/eq/hm_eq_slots.sv
../../../rtl/fft/hm_fft_cancel.sv
hm_symbols_formal.sv
