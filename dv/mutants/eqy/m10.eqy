# Reset value of the hm_fine state register (mutant M10)

# Read both designs without the simulation checks. The submodules are the
# same files on both sides and are kept as black boxes, so eqy compares their
# inputs and reuses their outputs.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy rtl/pkg/hm_pkg.sv rtl/common/hm_mult.sv rtl/common/hm_cmult.sv rtl/common/hm_delay.sv rtl/common/hm_valid_delay.sv rtl/common/hm_cordic_step.sv rtl/common/hm_cordic_core.sv rtl/common/hm_cordic.sv rtl/common/hm_radix4_step.sv rtl/fine/hm_fine_divider.sv rtl/fine/hm_fine.sv --top hm_fine
hierarchy -top hm_fine
blackbox hm_cmult* hm_mult* hm_delay* hm_valid_delay* hm_cordic* hm_radix4_step* hm_fine_divider*
proc
setattr -set init 2'b00 hm_fine/w:state_q

[gate]
read_slang -D SYNTHESIS --keep-hierarchy rtl/pkg/hm_pkg.sv rtl/common/hm_mult.sv rtl/common/hm_cmult.sv rtl/common/hm_delay.sv rtl/common/hm_valid_delay.sv rtl/common/hm_cordic_step.sv rtl/common/hm_cordic_core.sv rtl/common/hm_cordic.sv rtl/common/hm_radix4_step.sv rtl/fine/hm_fine_divider.sv gate/hm_fine.sv --top hm_fine
hierarchy -top hm_fine
blackbox hm_cmult* hm_mult* hm_delay* hm_valid_delay* hm_cordic* hm_radix4_step* hm_fine_divider*
proc
setattr -set init 2'b11 hm_fine/w:state_q

# Leave the state register unmatched, because the two sides encode the reset
# state differently. Each copy starts from its own reset value above, which is
# what rst_ni leaves behind, and the proof compares only what state_q drives.
[match *]
gold-nomatch state_q
gate-nomatch state_q

# Prove with PDR from the init values. A bounded induction does not start
# from them and can pass a reset value that is observable.
[strategy pdr]
use sby
engine abc pdr
