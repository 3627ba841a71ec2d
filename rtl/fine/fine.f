fine/hm_fine_divider.sv
fine/hm_fine.sv
