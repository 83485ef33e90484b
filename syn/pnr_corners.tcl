# Routed-layout summary of one run: size, slack per corner, routing
source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl

read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(RESULTS_DIR)/6_final.sdc
source $::env(PLATFORM_DIR)/setRC.tcl
set_propagated_clock [all_clocks]

# The final report extracts parasitics from the routed wires into this file.
# Without it the slack would come from placement estimates, so it is required.
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no $spef, the run did not finish"
}
read_spef $spef

set block [ord::get_db_block]
set report $::env(REPORTS_DIR)/pnr_summary.rpt
set out [open $report w]

# size, without fill and tap cells
set cells 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if { [string match "CORE_SPACER" $type] || [string match "CORE_WELLTAP" $type] } {
    continue
  }
  incr cells
}
puts $out "design $::env(DESIGN_NAME)"
puts $out "parameters $::env(VERILOG_TOP_PARAMS)"
puts $out "clock period $::env(ABC_CLOCK_PERIOD_IN_PS) ps"
puts $out "cells $cells"
puts $out [format "area %.1f um2" [expr {[rsz::design_area] * 1e12}]]

# routing: a signal net with two or more pins needs a wire
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] } {
    continue
  }
  set sig [$net getSigType]
  if { $sig == "POWER" || $sig == "GROUND" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}
puts $out "nets routed $routed"
puts $out "nets unrouted $unrouted"

# Paths found by one search are freed by the next, so each is printed at once.
# The depth counts the cells between the start and end points.
proc worst_line { corner delay } {
  set paths [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
               -group_path_count 1]
  set worst ""
  foreach path $paths {
    if { $worst == "" || [get_property $path slack] < [get_property $worst slack] } {
      set worst $path
    }
  }
  if { $worst == "" } {
    error "no constrained $delay path at corner $corner"
  }
  set depth 0
  set last ""
  foreach point [get_property $worst points] {
    set cell [get_full_name [get_cells -of_objects [get_property $point pin]]]
    if { $cell != $last } {
      incr depth
      set last $cell
    }
  }
  set kind [expr { $delay == "max" ? "setup" : "hold" }]
  return [format "%s %s slack %.1f ps depth %d from %s to %s" $corner $kind \
            [get_property $worst slack] [expr {max($depth - 2, 0)}] \
            [get_full_name [get_property $worst startpoint]] \
            [get_full_name [get_property $worst endpoint]]]
}

foreach corner $::env(CORNERS) {
  puts $out [worst_line $corner max]
  puts $out [worst_line $corner min]
}
close $out

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 1 \
    -fields {fanout input} -digits 1 >> $report
  report_checks -path_delay min -corner $corner -group_path_count 1 \
    -fields {fanout input} -digits 1 >> $report
}

puts [exec head -11 $report]
