# Cierzo-RDC timing constraints (ASAP7 units: ps)

set clk_period 2353
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# The phase code may shorten one period by 8/1024 of it at 8 lanes (8/512 at 4 lanes), and the
# frequency offset by 1000 ppm more, so the shortest period is kept as uncertainty.
set_clock_uncertainty -setup 40 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Port budgets: the AFE and controller registers sit next to the block
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max [expr {$clk_period * 0.30}] -clock clk $inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock clk $inputs
set_output_delay -max [expr {$clk_period * 0.30}] -clock clk $outputs
set_output_delay -min [expr {$clk_period * 0.05}] -clock clk $outputs
