# Post-synthesis timing at the slow corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Time data pins only, because the reset tree is not buffered before placement
set sta_recovery_removal_checks_enabled 0

# Loops named by the architecture, matched on endpoint names. Yosys names a
# flop after the output port it drives where there is one, so both names count.
set bank_state {used_q|write_next|row1_q|write_next_row|write_q|row2_q}
set free_state {free_q|free_map|keep_row_q|keep_any_q|skip_row_q|skip_any_q}
set loops {
  scheduler {u_egress\.u_sched\.}
  bank_allocation {u_alloc\.|u_bank\.(BANK)[\[$]|u_bank\..*u_macro/(addr_in|ce_in|we_in)}
  free_bitmap {u_bank\.(FREE)[\[$]}
}
set loops [string map [list BANK $bank_state FREE $free_state] $loops]
set path_limit 1000000
set corner WC

set report_file $::env(REPORTS_DIR)/qps_timing.rpt
set partial_file $report_file.partial
file delete -force $report_file
set out [open $partial_file w]

proc section { out title } {
  puts $out "\n== $title"
}

# Count the cells that a path passes through after its launch, leaving out
# the buffers that synthesis adds
proc logic_depth { path_end } {
  set depth 0
  foreach point [lrange [get_property $path_end points] 1 end] {
    set pin [get_property $point pin]
    if { [get_property $pin is_port] || [get_property $pin direction] != "output" } {
      continue
    }
    if { ![string match "BUF*" [get_property [get_cells -of_objects $pin] ref_name]] } {
      incr depth
    }
  }
  return $depth
}

# Name the unit that holds an endpoint, down to its second instance level,
# with generate indices folded so that every port and bank shares one line
proc unit_of { name } {
  set name [regsub {^u_switch\.} $name ""]
  set name [regsub {/[^/]*$} $name ""]
  set name [regsub -all {\[[0-9]+\]} $name {[*]}]
  set parts [split $name "."]
  set unit {}
  set levels 0
  foreach part [lrange $parts 0 end-1] {
    lappend unit $part
    if { [string match "u_*" $part] } {
      incr levels
      if { $levels == 2 } {
        break
      }
    }
  }
  if { $levels == 0 } {
    return "top"
  }
  return [join $unit "."]
}

proc path_line { path_end } {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set slack [get_property $path_end slack]
  return [format "%10.1f  %5d  %s  ->  %s" $slack [logic_depth $path_end] $start $end]
}

# Design figures
set block [ord::get_db_block]
set cells 0
set macros 0
set macro_area 0.0
set dbu [$block getDefUnits]
foreach inst [$block getInsts] {
  incr cells
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  }
}
puts "timing: $cells cells with $macros macros loaded"

section $out "design"
puts $out [format "cells %d" $cells]
puts $out [format "macros %d" $macros]
puts $out [format "macro_area_um2 %.1f" $macro_area]

# Count flip-flop bits per unit; every register cell holds one bit
set flop_bits [dict create]
foreach register [all_registers -cells] {
  set unit [unit_of [get_full_name $register]]
  dict incr flop_bits $unit
}
section $out "flops"
set flop_total 0
foreach unit [lsort [dict keys $flop_bits]] {
  puts $out "unit $unit [dict get $flop_bits $unit]"
  incr flop_total [dict get $flop_bits $unit]
}
puts $out "total $flop_total"

# Worst slacks of every path
puts "timing: worst slacks at the $corner corner"
set corner_scene [sta::find_scene $corner]
set worst_setup [sta::format_time [sta::worst_slack_scene $corner_scene max] 1]
set tns [sta::format_time [sta::total_negative_slack_scene_cmd $corner_scene max] 1]
set violations [sta::endpoint_violation_count max]
set worst_hold [sta::format_time [sta::worst_slack_scene [sta::find_scene BC] min] 1]

# Worst path launched by a reset synchronizer
set detail_file $::env(REPORTS_DIR)/qps_timing_paths.rpt
file delete -force $detail_file
set reset_starts {}
foreach register [all_registers] {
  if { [regexp {reset_sync\.} [get_full_name $register]] } {
    lappend reset_starts $register
  }
}
set reset_line "none"
set reset_slack 0.0
set reset_endpoints [dict create]
set reset_ports {}
if { [llength $reset_starts] > 0 } {
  set reset_path [lindex [find_timing_paths -path_delay max -corner $corner \
    -from $reset_starts -group_path_count 1 -sort_by_slack] 0]
  if { $reset_path != "" } {
    set reset_slack [get_property $reset_path slack]
    set reset_line [path_line $reset_path]
  }
  unset -nocomplain reset_path
  report_checks -path_delay max -corner $corner -from $reset_starts \
    -fields {fanout cap slew} -digits 1 > $detail_file

  # Count the data pins and flop enables that a reset synchronizer reaches,
  # per unit, because only control state may depend on the reset
  set reset_ends [find_timing_paths -path_delay max -corner $corner -from $reset_starts \
    -group_path_count $path_limit -endpoint_path_count 1]
  foreach path_end $reset_ends {
    set endpoint [get_full_name [get_property $path_end endpoint]]
    dict incr reset_endpoints [unit_of $endpoint]
    if { [get_property [get_property $path_end endpoint] is_port] } {
      lappend reset_ports $endpoint
    }
  }
  unset reset_ends

  # Leave the reset synchronizers out of the unit and loop sweeps below. Their
  # outputs drive one net to every reset pin, which only placement buffers,
  # and the paths they launch are reported on their own above.
  set_false_path -from $reset_starts
}
set data_setup [sta::format_time [sta::worst_slack_scene $corner_scene max] 1]
set data_violations [sta::endpoint_violation_count max]

section $out "slack"
puts $out [format "clock_period_ps %.1f" [get_property [get_clocks clk] period]]
puts $out "worst_setup_slack_ps $worst_setup"
puts $out "total_negative_slack_ps $tns"
puts $out "setup_violations $violations"
puts $out [format "reset_setup_slack_ps %.1f" $reset_slack]
puts $out "data_setup_slack_ps $data_setup"
puts $out "data_setup_violations $data_violations"
puts $out "worst_hold_slack_bc_ps $worst_hold"

section $out "reset"
puts $out $reset_line

section $out "reset_endpoints"
set reset_total 0
foreach unit [lsort [dict keys $reset_endpoints]] {
  puts $out "unit $unit [dict get $reset_endpoints $unit]"
  incr reset_total [dict get $reset_endpoints $unit]
}
puts $out "total $reset_total"

# Name the output ports a reset synchronizer reaches, because only the
# control outputs may be gated with the reset
section $out "reset_ports"
foreach port [lsort $reset_ports] {
  puts $out "port $port"
}

# Worst path of every endpoint, kept as text and pins because a later
# report_checks frees the path objects
puts "timing: collecting the worst path of every endpoint"
set path_ends [find_timing_paths -path_delay max -corner $corner \
  -group_path_count $path_limit -endpoint_path_count 1 -sort_by_slack]
puts "timing: [llength $path_ends] endpoints"
if { [llength $path_ends] >= $path_limit } {
  error "endpoint sweep stopped at $path_limit paths, so some units were not seen"
}

set unit_worst [dict create]
set loop_worst [dict create]
foreach path_end $path_ends {
  set end [get_full_name [get_property $path_end endpoint]]
  set unit [unit_of $end]
  set needed [expr { ![dict exists $unit_worst $unit] }]
  foreach { loop pattern } $loops {
    if { ![dict exists $loop_worst $loop] && [regexp $pattern $end] } {
      set needed 1
    }
  }
  if { !$needed } {
    continue
  }
  set record [list [get_property $path_end slack] [path_line $path_end] \
    [get_property $path_end endpoint]]
  if { ![dict exists $unit_worst $unit] } {
    dict set unit_worst $unit $record
  }
  foreach { loop pattern } $loops {
    if { ![dict exists $loop_worst $loop] && [regexp $pattern $end] } {
      dict set loop_worst $loop $record
    }
  }
}
unset path_ends

# Worst path per unit, worst first
section $out "units"
puts $out "     slack  depth  start  ->  end"
foreach { unit record } $unit_worst {
  puts $out "unit $unit"
  puts $out [lindex $record 1]
}

# Named loops
section $out "loops"
foreach { loop pattern } $loops {
  if { [dict exists $loop_worst $loop] } {
    set record [dict get $loop_worst $loop]
    puts $out [format "loop %s %.1f" $loop [lindex $record 0]]
    puts $out [lindex $record 1]
  } else {
    puts $out "loop $loop absent"
  }
}

# Full reports of the worst paths, the loops and every failing unit
close $out
report_checks -path_delay max -corner $corner -group_path_count 20 \
  -fields {fanout cap slew} -digits 1 >> $detail_file
foreach { loop record } $loop_worst {
  puts "timing: $loop detail"
  report_checks -path_delay max -corner $corner -to [lindex $record 2] \
    -fields {fanout cap slew} -digits 1 >> $detail_file
}
foreach { unit record } $unit_worst {
  if { [lindex $record 0] < 0 } {
    puts "timing: $unit detail"
    report_checks -path_delay max -corner $corner -to [lindex $record 2] \
      -fields {fanout cap slew} -digits 1 >> $detail_file
  }
}

set out [open $partial_file a]
section $out "end"
close $out
file rename -force $partial_file $report_file
puts "timing: report in $report_file"
