[options]
mode prove
timeout 480
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang hm_pkg.sv hm_reset_sync.sv hm_mult.sv hm_ctrl_pkg.sv hm_ctrl_validate.sv hm_ctrl_regs.sv hm_ctrl_slots.sv hm_ctrl_seq.sv hm_ctrl_stats.sv hm_ctrl_drops.sv hm_ctrl.sv hm_ctrl_formal.sv --top hm_ctrl_formal
hierarchy -top hm_ctrl_formal
proc
flatten
cutpoint w:u_dut.shadow w:u_dut.commit w:u_dut.enable w:u_dut.settings
prep -top hm_ctrl_formal

[files]
../../../rtl/pkg/hm_pkg.sv
../../../rtl/common/hm_reset_sync.sv
../../../rtl/common/hm_mult.sv
../../../rtl/ctrl/hm_ctrl_pkg.sv
../../../rtl/ctrl/hm_ctrl_validate.sv
../../../rtl/ctrl/hm_ctrl_regs.sv
../../../rtl/ctrl/hm_ctrl_slots.sv
../../../rtl/ctrl/hm_ctrl_seq.sv
../../../rtl/ctrl/hm_ctrl_stats.sv
../../../rtl/ctrl/hm_ctrl_drops.sv
../../../rtl/ctrl/hm_ctrl.sv
hm_ctrl_formal.sv
