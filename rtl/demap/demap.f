demap/hm_demap.sv
