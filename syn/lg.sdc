# One clock at 400 MHz; ASAP7 works in picoseconds
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# Hold gets less uncertainty than setup. Launch and capture share an edge, so
# jitter does not apply, and after CTS the propagated clock carries the skew.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Ports are registered on the far side; give them a fifth of the cycle each way
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

# Port delays count from the clock at one of our own registers. The far-side
# register hangs on the same balanced tree, and counted from the clock port
# instead every input-to-register path failed hold by the whole insertion
# delay once the clock was propagated.
set port_clock_pin [lindex [all_registers -clock_pins] 0]
set_input_delay  -max [expr {$clk_period * 0.2}] -clock clk -reference_pin $port_clock_pin $non_clock_inputs
set_input_delay  -min 20 -clock clk -reference_pin $port_clock_pin $non_clock_inputs
set_output_delay -max [expr {$clk_period * 0.2}] -clock clk -reference_pin $port_clock_pin [all_outputs]
set_output_delay -min 0 -clock clk -reference_pin $port_clock_pin [all_outputs]

# Each input is driven by a two-stage buffer on the far side, and each output
# drives the pins of four flop inputs (0.52 fF each at the slow corner)
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $non_clock_inputs
set_load 2.1 [all_outputs]
