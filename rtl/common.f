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
common/hm_twiddle_rom.sv
