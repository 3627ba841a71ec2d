`verilator_config

// A netlist is synthesized for one build and takes no parameter
lint_off -rule PINNOTFOUND -file "*/hm_tb_top.sv" -match "Parameter not found: 'Build'"
lint_off -rule PINNOTFOUND -file "*/hm_top.sv" -match "Parameter not found: *"

// Give cocotb the testbench ports
public_flat_rw -module "hm_tb_top" -var "*"
