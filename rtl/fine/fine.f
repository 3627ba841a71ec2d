fine/hm_fine.sv
