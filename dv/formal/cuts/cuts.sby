[options]
mode prove
timeout 480
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --blackboxed-module hm_ram_sp --blackboxed-module hm_ram_1r1w hm_pkg.sv hm_mult.sv hm_cmult.sv hm_cordic_step.sv hm_cordic_core.sv hm_cordic.sv hm_vector_fit.sv hm_divider.sv hm_delay.sv hm_valid_delay.sv hm_ram_sp.sv hm_ram_1r1w.sv hm_chest_pkg.sv hm_chest_phasor.sv hm_chest_noise.sv hm_chest_coherence.sv hm_twiddle_rom.sv hm_chest_ramp.sv hm_chest_unramp.sv hm_chest_restore.sv hm_chest_smooth.sv hm_chest_rotation.sv hm_chest_check.sv hm_chest_store.sv hm_chest.sv hm_cuts_formal.sv --top hm_cuts_formal
cutpoint -blackbox
prep -top hm_cuts_formal

[files]
../../../rtl/pkg/hm_pkg.sv
../../../rtl/common/hm_mult.sv
../../../rtl/common/hm_cmult.sv
../../../rtl/common/hm_cordic_step.sv
../../../rtl/common/hm_cordic_core.sv
../../../rtl/common/hm_cordic.sv
../../../rtl/common/hm_vector_fit.sv
../../../rtl/common/hm_divider.sv
../../../rtl/common/hm_delay.sv
../../../rtl/common/hm_valid_delay.sv
../../../rtl/common/hm_ram_sp.sv
../../../rtl/common/hm_ram_1r1w.sv
../../../rtl/chest/hm_chest_pkg.sv
../../../rtl/chest/hm_chest_phasor.sv
../../../rtl/chest/hm_chest_noise.sv
../../../rtl/chest/hm_chest_coherence.sv
../../../rtl/common/hm_twiddle_rom.sv
../../../rtl/chest/hm_chest_ramp.sv
../../../rtl/chest/hm_chest_unramp.sv
../../../rtl/chest/hm_chest_restore.sv
../../../rtl/chest/hm_chest_smooth.sv
../../../rtl/chest/hm_chest_rotation.sv
../../../rtl/chest/hm_chest_check.sv
../../../rtl/chest/hm_chest_store.sv
../../../rtl/chest/hm_chest.sv
hm_cuts_formal.sv
