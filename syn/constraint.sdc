# CLOCK
# Times are in picoseconds, the unit of the ASAP7 libraries.
set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk]
# Setup keeps 50 ps for jitter and for the wire estimate before routing.
# Hold is checked on propagated clocks, so skew is already in the arrival
# times and 10 ps is left for on-chip variation between launch and capture.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# PORT DELAYS
# The AXI peers and the neighbouring units are registered, so 40 % of the
# cycle is left outside the block for the peer's clock-to-output or setup and
# the wire. The minimum input delay of 2 % is a fast peer's clock-to-output,
# and the minimum output delay of -2 % is a peer's hold time.
set max_budget [expr {0.40 * $clk_period}]
set min_budget [expr {0.02 * $clk_period}]

# The peers are clocked from the same tree, so port delays are taken from the
# clock pin of a flop on the ungated tree rather than from the clock port.
# Without this a unit run sees every input launched at the port edge, about
# one insertion delay ahead of any flop, and hold repair floods the inputs.
proc prs_reference_pin {} {
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set gated 0
    foreach driver [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction == output"] {
      if {[string match ICG* [get_property [get_cells -of_objects $driver] ref_name]]} {
        set gated 1
      }
    }
    if {!$gated} {
      return $pin
    }
  }
  return ""
}
set reference_pin [prs_reference_pin]
set reference [expr {$reference_pin eq "" ? {} : [list -reference_pin $reference_pin]}]

set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $max_budget -clock clk {*}$reference $non_clock_inputs
set_input_delay -min $min_budget -clock clk {*}$reference $non_clock_inputs
set_output_delay -max $max_budget -clock clk {*}$reference [all_outputs]
set_output_delay -min [expr {-$min_budget}] -clock clk {*}$reference [all_outputs]

# RESET
# At the top the reset input drives only the asynchronous pins of the
# synchronizer, so it has no timing requirement and its release is timed from
# the synchronizer output. A unit's rst_n is that output, so in a unit run it
# keeps the port delays above and its recovery and removal are timed.
set design_name [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : $::env(DESIGN)}]
if {$design_name eq "prs_top"} {
  set_false_path -from [get_ports rst_n]
}
