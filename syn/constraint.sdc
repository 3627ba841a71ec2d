# Haramosh-OFDMRX timing constraints

# Clock of 96 MHz on the top level (clk) or on a unit (clk_i)
set clk_period 10.416
set clock_port [get_ports -quiet clk]
if {[llength $clock_port] == 0} {
  set clock_port [get_ports clk_i]
}
create_clock -name core_clock -period $clk_period $clock_port
set_clock_uncertainty -setup 0.25 [get_clocks core_clock]
set_clock_uncertainty -hold 0.05 [get_clocks core_clock]

# Budget 30 % of the period outside the block on either side. The minimum
# input delay stands for the clock-to-output time of the driving flop, and
# the minimum output delay of zero for a receiving flop with no hold time.
set io_max [expr {$clk_period * 0.3}]
set io_min_input 0.5
set io_min_output 0.0
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min_input -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min_output -clock core_clock [all_outputs]

# Drive and load the ports like a neighbouring block
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.01 [all_outputs]
