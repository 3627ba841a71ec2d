[options]
mode prove
timeout 480
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang hm_pkg.sv hm_replay_pkg.sv hm_replay_alloc.sv hm_replay_formal.sv --top hm_replay_formal
prep -top hm_replay_formal

[files]
../../../rtl/pkg/hm_pkg.sv
../../../rtl/replay/hm_replay_pkg.sv
../../../rtl/replay/hm_replay_alloc.sv
hm_replay_formal.sv
