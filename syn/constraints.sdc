set clk_period 3125
set clk_port [get_ports clk_i]

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# port delays
set input_ports [all_inputs -no_clocks]
set_input_delay -max [expr {0.2 * $clk_period}] -clock clk $input_ports
set_input_delay -min 50 -clock clk $input_ports
set_output_delay -max [expr {0.2 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
