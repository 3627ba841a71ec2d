[options]
mode prove
timeout 480
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --blackboxed-module hm_ram_1r1w hm_pkg.sv hm_ram_1r1w.sv hm_acq_pkg.sv hm_acq_ring.sv hm_ring_formal.sv --top hm_ring_formal
cutpoint -blackbox
prep -top hm_ring_formal

[files]
../../../rtl/pkg/hm_pkg.sv
../../../rtl/common/hm_ram_1r1w.sv
../../../rtl/acq/hm_acq_pkg.sv
../../../rtl/acq/hm_acq_ring.sv
hm_ring_formal.sv
