# Size and pre-placement setup timing of one synthesized unit or sub-module
source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl

# The canonical 1_synth.sdc is written without the pre-placement reset
# exception, so we read the project SDC again with SYN_PRE_PLACE set.
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl

set report $::env(REPORTS_DIR)/synth_timing.rpt
set out [open $report w]

# size
set block [ord::get_db_block]
set cell_count [llength [$block getInsts]]
set area_um2 [expr {[rsz::design_area] * 1e12}]

# worst setup path, and worst between registers
# Paths found by one search are freed by the next, so each is printed at once.
proc worst_line { label args } {
  set worst ""
  foreach path [find_timing_paths -path_delay max -corner WC -sort_by_slack \
                  -group_path_count 1 {*}$args] {
    if { $worst == "" || [get_property $path slack] < [get_property $worst slack] } {
      set worst $path
    }
  }
  if { $worst == "" } {
    return "$label none"
  }
  set slack [get_property $worst slack]
  set start [get_full_name [get_property $worst startpoint]]
  set end [get_full_name [get_property $worst endpoint]]
  return [format "%s slack %.1f ps from %s to %s" $label $slack $start $end]
}

set worst [worst_line "worst"]
set worst_reg [worst_line "worst register to register" \
                 -from [all_registers -clock_pins] -to [all_registers -data_pins]]
if { $worst == "worst none" } {
  close $out
  error "no constrained setup path in $::env(DESIGN_NAME)"
}

puts $out "design $::env(DESIGN_NAME)"
puts $out "parameters $::env(VERILOG_TOP_PARAMS)"
puts $out "clock period $::env(ABC_CLOCK_PERIOD_IN_PS) ps, corner WC"
puts $out "cells $cell_count"
puts $out [format "area %.1f um2" $area_um2]
puts $out $worst
puts $out $worst_reg
puts $out [format "tns %.1f ps" [sta::total_negative_slack_cmd max]]
close $out

# paths in full, for the logic on them
report_checks -path_delay max -corner WC -group_path_count 1 \
  -fields {fanout input} -digits 1 >> $report
report_checks -path_delay max -corner WC -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -fields {fanout input} -digits 1 >> $report

puts [exec head -9 $report]
