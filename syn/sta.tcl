# Timing of the synthesized netlist at the slow and fast corners

set syn_dir [file dirname [info script]]
set platform_dir $::env(FLOW_HOME)/platforms/ihp-sg13g2
set sram_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
set path_count $::env(HM_PATH_COUNT)

# Time both corners unless one is named. The full design times each corner
# in its own run, because both at once ran out of memory on a 23 GB machine.
set corners {slow fast}
if {[info exists ::env(HM_CORNERS)]} {
  set corners $::env(HM_CORNERS)
}
set corner_libs {
  slow {sg13g2_stdcell_slow_1p08V_125C.lib *_slow_1p08V_125C.lib}
  fast {sg13g2_stdcell_fast_1p32V_m40C.lib *_fast_1p32V_m55C.lib}
}

# Read the technology, the cells and the macros of each corner
puts "sta: reading LEF and Liberty for the $corners corners"
read_lef $platform_dir/lef/sg13g2_tech.lef
read_lef $platform_dir/lef/sg13g2_stdcell.lef
foreach lef [lsort [glob $sram_dir/lef/*.lef]] {
  read_lef $lef
}
define_corners {*}$corners
foreach corner $corners {
  lassign [dict get $corner_libs $corner] cell_lib macro_pattern
  read_liberty -corner $corner $platform_dir/lib/$cell_lib
  foreach lib [lsort [glob $sram_dir/lib/$macro_pattern]] {
    read_liberty -corner $corner $lib
  }
}

# Link the netlist
puts "sta: linking $::env(HM_TOP)"
read_verilog $::env(HM_NETLIST)
link_design $::env(HM_TOP)
read_sdc $syn_dir/constraint.sdc
source $platform_dir/setRC.tcl

# Rebuild the buffering as the floorplan step does. The mapped netlist drives
# some nets through long chains of small buffers and others with hundreds of
# loads, and either would hide the logic paths. No wires are placed, so the
# wire delay is left out.
puts "sta: rebuffering"
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
remove_buffers
repair_design -pre_placement

# Time data pins only. The reset nets have no buffer tree before placement,
# so their recovery and removal checks are left to the layout flow.
set sta_recovery_removal_checks_enabled 0

# Split the paths by where they start and end, because the port delays of a
# unit are only an estimate of its neighbours
set registers [all_registers]
group_path -name reg_to_reg -from $registers -to $registers
group_path -name input_to_reg -from [all_inputs] -to $registers
group_path -name reg_to_output -from $registers -to [all_outputs]
group_path -name input_to_output -from [all_inputs] -to [all_outputs]

# Report the worst paths of one check at one corner
proc report_corner {check corner path_count} {
  puts "sta: $check paths at the $corner corner"
  report_checks -path_delay $check -scenes $corner -format slack_only -digits 3
  report_checks -path_delay $check -scenes $corner -format summary \
    -group_path_count $path_count -digits 3
  report_checks -path_delay $check -scenes $corner -fields {fanout capacitance slew} -digits 3
}

# Check setup and hold at every corner timed
foreach corner $corners {
  foreach check {max min} {
    report_corner $check $corner $path_count
  }
}

# Report the worst slack of each check at each corner, failing on a corner
# that gives no figure
puts "sta: totals"
foreach corner $corners {
  foreach check {max min} {
    set slack [sta::worst_slack -$check -corner $corner]
    if {$slack eq "" || abs($slack) > 1e20} {
      puts "sta: no $check slack at the $corner corner"
      exit 1
    }
    puts [format "worst slack %s %s %.3f" $check $corner $slack]
  }
}
report_tns -max -digits 3
report_tns -min -digits 3

# Return the worst slack of the paths that end in some registers
proc worst_slack_to {check corner registers} {
  set worst ""
  foreach path [find_timing_paths -path_delay $check -scenes $corner -to $registers \
      -sort_by_slack -group_path_count 1] {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    return "none"
  }
  return [format "%.3f" $worst]
}

# Sort the registers by the instance below the top that holds them
set instance_registers [dict create]
foreach register [all_registers] {
  if {[regexp {^([^./]+)[./]} [get_full_name $register] -> instance]} {
    dict lappend instance_registers $instance $register
  }
}

# Report the worst slack of every instance below the top
foreach corner $corners {
  foreach check {max min} {
    puts "sta: worst $check slack per instance at the $corner corner"
    foreach instance [lsort [dict keys $instance_registers]] {
      set registers [dict get $instance_registers $instance]
      puts [format "instance %-12s %s %s %9s" $instance $corner $check \
        [worst_slack_to $check $corner $registers]]
    }
  }
}
puts "sta: done"
