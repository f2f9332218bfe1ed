# Constraints of one unit laid out alone, in picoseconds

set clock_period 2500
create_clock -name core_clk -period $clock_period [get_ports i_clk]

# A unit alone sees the other units and the subsystem's ports through its own. In the full design's
# synthesis (make synth) the top ports take 30% of the period outside and the worst path still
# meets 400 MHz, so every unit port gets the same 30% for the logic beyond it. The minimum of 50 ps
# stands for a flop of another unit and its wire, so that hold is fixed against a short path.
set io_max [expr {0.3 * $clock_period}]
set io_min 50
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock core_clk -max $io_max $data_inputs
set_input_delay -clock core_clk -min $io_min $data_inputs
set_output_delay -clock core_clk -max $io_max [all_outputs]
set_output_delay -clock core_clk -min $io_min [all_outputs]

# The Q-Channel request is asynchronous and only enters through the two-flop synchronizer.
set qreq [get_ports -quiet i_qreq_n]
if {[llength $qreq] > 0} {
  set_false_path -from $qreq
}
