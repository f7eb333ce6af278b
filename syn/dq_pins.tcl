# PORT EDGES
# Scale beats enter on the left above the scale store, the array and
# sequencer ports on the right above the bundle store, the job fields and
# the rest on top
set left_ports {}
set right_ports {}
set top_ports {}
foreach port [get_ports *] {
  set name [get_name $port]
  if {[string match prs_dec_* $name]} {
    lappend left_ports $port
  } elseif {[string match prs_seq_job_info* $name]} {
    lappend top_ports $port
  } elseif {[string match prs_lut_* $name] || [string match prs_seq_* $name]} {
    lappend right_ports $port
  } else {
    lappend top_ports $port
  }
}
set_io_pin_constraint -region left:180-249 -pin_names $left_ports
set_io_pin_constraint -region right:180-249 -pin_names $right_ports
set_io_pin_constraint -region top:* -pin_names $top_ports
