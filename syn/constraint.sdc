# One clock at 600 MHz, tightened to 1.665 ns for an ADC at +1,000 ppm
current_design $::env(DESIGN_NAME)

set clk_name core_clock
set clk_period 1665
set io_max [expr {$clk_period * 0.3}]
set io_min 20

create_clock -name $clk_name -period $clk_period [get_ports clk]

# every port is registered on both sides, so a third of the period is left
# for the logic outside the block
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock $clk_name $data_inputs
set_input_delay -min $io_min -clock $clk_name $data_inputs
set_output_delay -max $io_max -clock $clk_name [all_outputs]
set_output_delay -min $io_min -clock $clk_name [all_outputs]
