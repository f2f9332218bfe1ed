# Greipstad-IFU constraints, in picoseconds

# core clock, shared with AXI and APB
set clock_period 2500
create_clock -name core_clk -period $clock_period [get_ports i_clk]

# Ports see the core, the AXI fabric and the APB bridge on the same clock. Every port gets 30% of the
# period for the logic outside, and a small minimum for hold.
set io_max [expr {0.3 * $clock_period}]
set io_min 50
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock core_clk -max $io_max $data_inputs
set_input_delay -clock core_clk -min $io_min $data_inputs
set_output_delay -clock core_clk -max $io_max [all_outputs]
set_output_delay -clock core_clk -min $io_min [all_outputs]

# The Q-Channel request is asynchronous and only enters through the two-flop synchronizer.
set_false_path -from [get_ports i_qreq_n]
