# Unit layout figures per corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Read the extracted parasitics of the routed unit
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "qps_pnr: $spef not found"
}
read_spef $spef

set report_file $::env(REPORTS_DIR)/qps_pnr.rpt
set partial_file $report_file.partial
file delete -force $report_file
set out [open $partial_file w]

proc section { out title } {
  puts $out "\n== $title"
}

# Count cells and macros, leaving out fill, tap and end cells
set block [ord::get_db_block]
set dbu [$block getDefUnits]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set physical 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif { [$master isFiller] || [$master isEndCap]
    || [string match "CORE_WELLTAP" [$master getType]]
    || [string match "CORE_SPACER" [$master getType]] } {
    incr physical
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
set die [$block getDieArea]

section $out "design"
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "cell_area %.1f" $cell_area]
puts $out [format "macro_area %.1f" $macro_area]
puts $out [format "core_area %.1f" $core_area]
puts $out [format "die_width %.2f" [expr {double([$die dx]) / $dbu}]]
puts $out [format "die_height %.2f" [expr {double([$die dy]) / $dbu}]]
puts $out [format "utilization %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
puts $out "physical_cells $physical"

# Find signal nets with more than one pin and no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
section $out "routing"
puts $out "unrouted_nets $unrouted"

# Worst and total slack of each corner
section $out "slack"
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [sta::worst_slack -corner $corner $min_max]
    set total [sta::total_negative_slack -corner $corner $min_max]
    puts $out [format "%s_%s_worst %.1f" $corner $check $worst]
    puts $out [format "%s_%s_total %.1f" $corner $check $total]
  }
}

section $out "end"
close $out

# Write the worst paths beside the figures
set path_file $::env(REPORTS_DIR)/qps_pnr_paths.rpt
file delete -force $path_file
foreach corner $::env(CORNERS) {
  foreach min_max {max min} {
    report_checks -corner $corner -path_delay $min_max -group_path_count 5 -fields {slew cap fanout} \
      -format full_clock_expanded >> $path_file
  }
}

file rename -force $partial_file $report_file
puts "qps_pnr: wrote $report_file"
