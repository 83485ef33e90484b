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
puts $out "tns [sta::format_time [sta::total_negative_slack_cmd max] 1] ps"

# macros and block models, whose paths the register lines above may not show
set macro_masters [dict create]
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    dict set macro_masters [[$inst getMaster] getName] 1
  }
}
set macros {}
foreach master [dict keys $macro_masters] {
  lappend macros {*}[get_cells -hierarchical -filter "ref_name == $master" *]
}
if { [llength $macros] > 0 } {
  puts $out "macros [llength $macros]"
  puts $out [worst_line "worst from macros" -from $macros]
  puts $out [worst_line "worst into macros" -to $macros]
  puts $out [worst_line "worst into macros from registers" \
               -from [all_registers -clock_pins] -to $macros]
}
close $out

# paths in full, for the logic on them
report_checks -path_delay max -corner WC -group_path_count 1 \
  -fields {fanout input} -digits 1 >> $report
report_checks -path_delay max -corner WC -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -fields {fanout input} -digits 1 >> $report

puts [exec head -9 $report]

# Timing model and a pin-only LEF of this block, so that a larger unit can
# instantiate it as a macro (SYN_BLOCKS). The LEF has no real geometry and
# serves synthesis runs only.
if { [info exists ::env(SYN_WRITE_MODEL)] && $::env(SYN_WRITE_MODEL) } {
  set name $::env(DESIGN_NAME)
  set model_lib $::env(RESULTS_DIR)/$name.lib
  write_timing_model -scene WC -library_name ${name}_model -cell_name $name $model_lib

  # The model writer leaves the semicolon off the area attribute.
  set handle [open $model_lib r]
  set text [read $handle]
  close $handle
  regsub -line {^(\s*area : [0-9.]+)\s*$} $text {\1;} text
  set handle [open $model_lib w]
  puts -nonewline $handle $text
  close $handle

  set side [format "%.3f" [expr { max(sqrt($area_um2), 1.0) }]]
  set lef [open $::env(RESULTS_DIR)/$name.lef w]
  puts $lef "VERSION 5.8 ;"
  puts $lef {BUSBITCHARS "[]" ;}
  puts $lef {DIVIDERCHAR "/" ;}
  puts $lef "MACRO $name"
  puts $lef "  CLASS BLOCK ;"
  puts $lef "  ORIGIN 0 0 ;"
  puts $lef "  SIZE $side BY $side ;"
  foreach bterm [$block getBTerms] {
    set pin [$bterm getName]
    set use [expr { [$bterm getSigType] == "CLOCK" || $pin == "clk" ? "CLOCK" : "SIGNAL" }]
    puts $lef "  PIN $pin"
    puts $lef "    DIRECTION [string tolower [$bterm getIoType]] ;"
    puts $lef "    USE $use ;"
    puts $lef "    PORT"
    puts $lef "      LAYER M2 ;"
    puts $lef "        RECT 0 0 0.018 0.018 ;"
    puts $lef "    END"
    puts $lef "  END $pin"
  }
  puts $lef "END $name"
  puts $lef "END LIBRARY"
  close $lef
  puts "model $model_lib"
}
