# One clock at 575 MHz. ASAP7 libraries time in picoseconds.
set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# The AXI peers are registered, so a port keeps 40 % of the cycle for the
# peer's clock-to-output and wire and the engine gets the rest.
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max [expr {0.4 * $clk_period}] -clock clk $non_clock_inputs
set_input_delay -min 20 -clock clk $non_clock_inputs
set_output_delay -max [expr {0.4 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min -20 -clock clk [all_outputs]

# The reset input goes through the synchronizer, so only its release is timed
# inside the block.
set_false_path -from [get_ports rst_n]
