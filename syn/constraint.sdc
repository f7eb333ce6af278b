# CLOCK
# Times are in picoseconds, the unit of the ASAP7 libraries.
set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORT DELAYS
# The AXI peers are registered, so 40 % of the cycle is left outside the block
# for the peer's clock-to-output and the wire.
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max [expr {0.4 * $clk_period}] -clock clk $non_clock_inputs
set_input_delay -min 20 -clock clk $non_clock_inputs
set_output_delay -max [expr {0.4 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min -20 -clock clk [all_outputs]

# RESET
# The reset input is asynchronous and drives only the asynchronous pins of the
# synchronizer, so it has no timing requirement. Its release is timed from the
# synchronizer output.
set_false_path -from [get_ports rst_n]
