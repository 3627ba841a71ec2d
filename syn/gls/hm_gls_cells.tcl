# Cell models for Verilator from the Liberty functions

set platform_dir $::env(FLOW_HOME)/platforms/ihp-sg13g2

# Skip the cells without a function. The clock gates and the bus holder have
# none in Liberty, and a netlist that uses them fails to link in Verilator.
yosys read_liberty -ignore_miss_func $platform_dir/lib/sg13g2_stdcell_typ_1p20V_25C.lib
yosys proc
yosys write_verilog -noattr $::env(HM_CELLS)
yosys log "gls: wrote $::env(HM_CELLS)"
