# One clock at 600 MHz, constrained at 1.665 ns for an ADC at +1,000 ppm
current_design $::env(DESIGN_NAME)

set clk_name core_clock
set clk_period 1665
set io_max [expr {$clk_period * 0.3}]
set io_min 20

create_clock -name $clk_name -period $clk_period [get_ports clk]

# unit ports are registered on both sides, so 30% of the period is left for
# the wiring outside the block
#
# The registers that drive a unit's inputs sit in its neighbours, whose clock
# arrives about as late as this block's own. Inputs are therefore timed from a
# virtual clock whose source latency is the block's insertion delay at the
# slow corner (445 ps in dvk_ctl at SPC=4). Without it every input misses hold
# by that delay once the clock tree is built, and a latency given without
# -source would be dropped there. Outputs stay on the real clock, so their
# setup check is pessimistic by the same amount. The synthesis report has an
# ideal clock and leaves the latency out.
set io_clock io_clock
set io_latency 450
if {[info exists ::env(SYN_IO_LATENCY)]} {
  set io_latency $::env(SYN_IO_LATENCY)
}
if {[info exists ::env(SYN_PRE_PLACE)] && $::env(SYN_PRE_PLACE)} {
  set io_latency 0
}
create_clock -name $io_clock -period $clk_period
set_clock_latency -source $io_latency [get_clocks $io_clock]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock $io_clock $data_inputs
set_input_delay -min $io_min -clock $io_clock $data_inputs
set_output_delay -max $io_max -clock $clk_name [all_outputs]
set_output_delay -min $io_min -clock $clk_name [all_outputs]

# Before placement the reset is one unbuffered net to every control flop, so
# the synthesis report (SYN_PRE_PLACE set) times data pins only. The reset
# input and the flop that registers it are false paths there. Layout leaves
# this out and times the reset once it is buffered.
if {[info exists ::env(SYN_PRE_PLACE)] && $::env(SYN_PRE_PLACE)} {
  set reset_port [get_ports -quiet rst_n]
  if {[llength $reset_port] > 0} {
    set_false_path -from $reset_port
    set registers [dict create]
    foreach flop [all_registers -cells] {
      dict set registers [get_full_name $flop] 1
    }
    set reset_pins [get_pins -quiet -of_objects [get_nets -quiet rst_n] -filter "direction == input"]
    foreach load [get_cells -quiet -of_objects $reset_pins] {
      if {[dict exists $registers [get_full_name $load]]} {
        set_false_path -from $load
      }
    }
  }
}
