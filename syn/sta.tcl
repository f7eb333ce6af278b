# LIBRARIES
define_corners WC BC
foreach lib $::env(WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIBS) {
  read_liberty -corner BC $lib
}

# DESIGN
read_verilog $::env(NETLIST)
link_design $::env(DESIGN)
read_sdc $::env(SDC)
set report_dir $::env(REPORT_DIR)

# Before placement the reset nets are unbuffered, so recovery and removal are
# timed only on a routed netlist, which comes with its parasitics.
if {[info exists ::env(SPEF)] && $::env(SPEF) ne ""} {
  read_spef $::env(SPEF)
  set_propagated_clock [all_clocks]
  set sta_recovery_removal_checks_enabled 1
} else {
  set sta_recovery_removal_checks_enabled 0
}

# CELL COUNT
proc unit_of {name} {
  if {[regexp {^\\?(u_[A-Za-z0-9_]+)[./]} $name match unit]} {
    return $unit
  }
  return $::env(DESIGN)
}

set macros {}
set unit_cells {}
set unit_flops {}
set unit_macros {}
set unlinked 0
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  set name [get_full_name $inst]
  set unit [unit_of $name]
  dict incr unit_cells $unit
  set ref [get_property $inst ref_name]
  if {[string match fakeram* $ref]} {
    lappend macros $name
    dict incr unit_macros $unit
  } elseif {[get_property $inst liberty_cell] eq ""} {
    puts "error: $name has no library cell ($ref)"
    incr unlinked
  }
}
foreach inst [all_registers -cells -edge_triggered] {
  set name [get_full_name $inst]
  if {![string match fakeram* [get_property $inst ref_name]]} {
    dict incr unit_flops [unit_of $name]
  }
}
set cells_total 0
set flops_total 0
puts "== cells"
puts [format "%-24s %9s %8s %6s" unit instances flops macros]
foreach unit [lsort [dict keys $unit_cells]] {
  set cells [dict get $unit_cells $unit]
  set flops [expr {[dict exists $unit_flops $unit] ? [dict get $unit_flops $unit] : 0}]
  set unit_macro_count [expr {[dict exists $unit_macros $unit] ? [dict get $unit_macros $unit] : 0}]
  puts [format "%-24s %9d %8d %6d" $unit $cells $flops $unit_macro_count]
  incr cells_total $cells
  incr flops_total $flops
}
puts [format "%-24s %9d %8d %6d" total $cells_total $flops_total [llength $macros]]
puts "instances $cells_total"
puts "flops $flops_total"
puts "macros [llength $macros]"
if {$unlinked > 0} {
  puts "error: $unlinked instances without a library cell"
  exit 1
}

# PATH SUMMARY
# Logic depth counts the cell outputs on the path after the launch point.
proc path_header {} {
  puts [format "%9s %5s  %s" slack depth "start -> end"]
}

proc path_rows {paths} {
  foreach path $paths {
    set start_pin [get_property $path startpoint]
    set start_inst ""
    if {![get_property $start_pin is_port]} {
      set start_inst [get_full_name [$start_pin instance]]
    }
    set depth 0
    foreach point [get_property $path points] {
      set pin [get_property $point pin]
      if {[get_property $pin is_port] || [get_property $pin direction] ne "output"} {
        continue
      }
      if {[get_full_name [$pin instance]] ne $start_inst} {
        incr depth
      }
    }
    puts [format "%9.1f %5d  %s -> %s" [get_property $path slack] $depth \
      [get_full_name $start_pin] [get_full_name [get_property $path endpoint]]]
  }
}

# SLACK
foreach corner {WC BC} {
  foreach check {max min} {
    set name [expr {$check eq "max" ? "setup" : "hold"}]
    puts [format "%s %s worst slack %.1f ps" $name $corner \
      [sta::worst_slack -$check -corner $corner]]
  }
}
puts "setup violating endpoints [sta::endpoint_violation_count max]"
puts "hold violating endpoints [sta::endpoint_violation_count min]"

# WORST PATHS
puts "== setup paths WC"
path_header
path_rows [find_timing_paths -path_delay max -scenes WC -group_path_count 20 \
  -endpoint_path_count 1 -sort_by_slack]
puts "== hold paths BC"
path_header
path_rows [find_timing_paths -path_delay min -scenes BC -group_path_count 10 \
  -endpoint_path_count 1 -sort_by_slack]

# WORST PATH PER UNIT
set unit_setup {}
set unit_hold {}
foreach pin [sta::endpoints] {
  set unit [unit_of [get_full_name $pin]]
  set setup [get_property $pin slack_max]
  set hold [get_property $pin slack_min]
  if {![dict exists $unit_setup $unit] || $setup < [lindex [dict get $unit_setup $unit] 0]} {
    dict set unit_setup $unit [list $setup $pin]
  }
  if {![dict exists $unit_hold $unit] || $hold < [lindex [dict get $unit_hold $unit] 0]} {
    dict set unit_hold $unit [list $hold $pin]
  }
}
# Each search frees the paths of the previous one, so rows are printed as
# they are found.
puts "== setup per unit WC"
path_header
foreach unit [lsort [dict keys $unit_setup]] {
  path_rows [find_timing_paths -path_delay max -scenes WC \
    -to [lindex [dict get $unit_setup $unit] 1]]
}
puts "== hold per unit BC"
path_header
foreach unit [lsort [dict keys $unit_hold]] {
  path_rows [find_timing_paths -path_delay min -scenes BC \
    -to [lindex [dict get $unit_hold $unit] 1]]
}

# DETAILED REPORTS
report_checks -path_delay max -scenes WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout slew capacitance} -digits 1 > $report_dir/setup_wc.rpt
report_checks -path_delay max -scenes BC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout slew capacitance} -digits 1 > $report_dir/setup_bc.rpt
report_checks -path_delay min -scenes BC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout slew capacitance} -digits 1 > $report_dir/hold_bc.rpt
report_checks -path_delay min -scenes WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout slew capacitance} -digits 1 > $report_dir/hold_wc.rpt
check_setup -verbose > $report_dir/check_setup.rpt
puts "== end"
