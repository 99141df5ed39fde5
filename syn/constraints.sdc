set clk_period 3125
set clk_port [get_ports clk_i]

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Input delays are taken from the clock at one flop of the design, because the flops that
# drive these ports in the block sit on the same clock tree. Against the ideal clock every
# input-to-flop path of a unit laid out alone fails hold by the whole insertion delay.
set flop_names {}
foreach flop [all_registers -cells -edge_triggered] {
  if {[string match DFF* [get_property $flop ref_name]]} {
    lappend flop_names [get_full_name $flop]
  }
}
# a unit whose only clocked cells are macros takes the clock pin of a macro instead
set clock_pin CLK
if {[llength $flop_names] == 0} {
  foreach macro [get_cells -hierarchical -filter "ref_name =~ fake*"] {
    lappend flop_names [get_full_name $macro]
  }
  set clock_pin clk
}
set reference {}
if {[llength $flop_names] > 0} {
  set reference [list -reference_pin [get_pins [lindex [lsort $flop_names] 0]/$clock_pin]]
}

# port delays
set input_ports [all_inputs -no_clocks]
set_input_delay -max [expr {0.2 * $clk_period}] -clock clk {*}$reference $input_ports
set_input_delay -min 50 -clock clk {*}$reference $input_ports
set_output_delay -max [expr {0.2 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
