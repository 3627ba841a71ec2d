nco/hm_nco_sine_rom.sv
nco/hm_nco.sv
