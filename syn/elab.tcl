# Elaboration check for one build

yosys read_slang -F $::env(HM_FILELIST) --top hm_top
yosys hierarchy -check -top hm_top
yosys proc
yosys flatten
yosys opt_clean

# Fail on latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Fail on loops, undriven and multiply driven nets
yosys check -assert
yosys log "elab: no latch, loop or driver fault"
