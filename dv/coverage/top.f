dv/coverage/hm_top_cover.sv
dv/coverage/hm_top_cover_bind.sv
