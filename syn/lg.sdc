# One clock at 400 MHz; ASAP7 works in picoseconds
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Ports are registered on the far side; give them a fifth of the cycle each way
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay  -max [expr {$clk_period * 0.2}] -clock clk $non_clock_inputs
set_input_delay  -min 20 -clock clk $non_clock_inputs
set_output_delay -max [expr {$clk_period * 0.2}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
