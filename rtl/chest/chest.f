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
