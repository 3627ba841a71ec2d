ctrl/hm_ctrl_pkg.sv
ctrl/hm_ctrl_validate.sv
ctrl/hm_ctrl_regs.sv
ctrl/hm_ctrl_slots.sv
ctrl/hm_ctrl_seq.sv
ctrl/hm_ctrl_stats.sv
ctrl/hm_ctrl_drops.sv
ctrl/hm_ctrl.sv
