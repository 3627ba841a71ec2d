eq/hm_eq_weights.sv
eq/hm_eq_intake.sv
eq/hm_eq_combine.sv
eq/hm_eq_pilots.sv
eq/hm_eq_cuts.sv
eq/hm_eq_slots.sv
eq/hm_eq_issue.sv
eq/hm_eq_readout.sv
eq/hm_eq.sv
