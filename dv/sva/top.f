dv/sva/hm_ctrl_sva.sv
dv/sva/hm_chest_sva.sv
dv/sva/hm_replay_sva.sv
dv/sva/hm_frame_source_sva.sv
dv/sva/hm_credit_sva.sv
dv/sva/hm_eq_slots_sva.sv
