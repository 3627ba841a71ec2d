# Sign-off figures of a finished layout

set signoff_file [file join $::env(REPORTS_DIR) hm_signoff.rpt]
set signoff [open $signoff_file w]

# Write the worst setup and hold slack at both corners
foreach corner {slow fast} {
  foreach check {max min} {
    set slack [sta::worst_slack -$check -corner $corner]
    puts $signoff [format "slack %s %s %.3f" $check $corner $slack]
  }
}

# Count signal nets with and without routing
set block [ord::get_db_block]
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terms < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $signoff "nets routed $routed"
puts $signoff "nets unrouted $unrouted"

# Count the standard cells and the macros, each with its area
set cells 0
set area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP}} {
    continue
  }
  set inst_area [expr {double([$master getWidth]) * [$master getHeight]}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $inst_area}]
  } else {
    incr cells
    set area [expr {$area + $inst_area}]
  }
}
set dbu [$block getDbUnitsPerMicron]
puts $signoff [format "cells %d" $cells]
puts $signoff [format "area_um2 %.1f" [expr {$area / $dbu / $dbu}]]
puts $signoff [format "macros %d" $macros]
puts $signoff [format "macro_area_um2 %.1f" [expr {$macro_area / $dbu / $dbu}]]
close $signoff
puts "signoff: wrote $signoff_file"
