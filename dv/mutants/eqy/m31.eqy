# Reset value of the last-beat flag at the replay writer's lookup stage (mutant M31)

# Read both designs without the simulation checks. The writer has no
# submodules.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy rtl/pkg/hm_pkg.sv rtl/replay/hm_replay_pkg.sv rtl/replay/hm_replay_writer.sv --top hm_replay_writer
hierarchy -top hm_replay_writer
proc
setattr -set init 1'b0 hm_replay_writer/w:s1_last_q
setattr -set init 1'b0 hm_replay_writer/w:s2_last_q
setattr -set init 1'b0 hm_replay_writer/w:s3_last_q
setattr -set init 1'b0 hm_replay_writer/w:s1_valid_q
setattr -set init 1'b0 hm_replay_writer/w:s2_valid_q
setattr -set init 1'b0 hm_replay_writer/w:s3_valid_q

[gate]
read_slang -D SYNTHESIS --keep-hierarchy rtl/pkg/hm_pkg.sv rtl/replay/hm_replay_pkg.sv gate/hm_replay_writer.sv --top hm_replay_writer
hierarchy -top hm_replay_writer
proc
setattr -set init 1'b1 hm_replay_writer/w:s1_last_q
setattr -set init 1'b0 hm_replay_writer/w:s2_last_q
setattr -set init 1'b0 hm_replay_writer/w:s3_last_q
setattr -set init 1'b0 hm_replay_writer/w:s1_valid_q
setattr -set init 1'b0 hm_replay_writer/w:s2_valid_q
setattr -set init 1'b0 hm_replay_writer/w:s3_valid_q

# The two sides differ in the last-beat flag only until the first clock edge,
# while the valid flags beside it are low. Leave both chains unmatched, so the
# proof starts them from their reset values and compares what they drive.
[match *]
gold-nomatch s1_last_q
gold-nomatch s2_last_q
gold-nomatch s3_last_q
gold-nomatch s1_valid_q
gold-nomatch s2_valid_q
gold-nomatch s3_valid_q
gate-nomatch s1_last_q
gate-nomatch s2_last_q
gate-nomatch s3_last_q
gate-nomatch s1_valid_q
gate-nomatch s2_valid_q
gate-nomatch s3_valid_q

# Prove every partition from the reset state with PDR. Plain induction would
# flush the three-stage pipeline and never look at the reset values.
[strategy pdr]
use sby
engine abc pdr
