[options]
mode prove
timeout 480
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang hm_pkg.sv hm_replay_pkg.sv hm_replay_reader.sv hm_reader_formal.sv --top hm_reader_formal
prep -top hm_reader_formal

[files]
../../../rtl/pkg/hm_pkg.sv
../../../rtl/replay/hm_replay_pkg.sv
../../../rtl/replay/hm_replay_reader.sv
hm_reader_formal.sv
