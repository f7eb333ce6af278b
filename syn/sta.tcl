# Times a synthesized netlist at the slow (WC) and fast (BC) corners.
set platform $::env(FLOW_HOME)/platforms/asap7
define_corners slow fast
foreach lib [glob $platform/lib/NLDM/*RVT_SS*.lib*] {
  read_liberty -corner slow $lib
}
foreach lib [glob $platform/lib/NLDM/*RVT_FF*.lib*] {
  read_liberty -corner fast $lib
}
read_liberty -corner slow $platform/lib/NLDM/fakeram7_256x256.lib
read_liberty -corner fast $platform/lib/NLDM/fakeram7_256x256.lib
read_verilog $::env(NETLIST)
link_design prs_top
read_sdc $::env(SDC)
report_checks -path_delay max -corner slow -group_path_count 10 -format end
report_checks -path_delay max -corner slow -fields {fanout}
report_checks -path_delay min -corner fast -format end -group_path_count 5
puts "worst setup slack [sta::worst_slack_cmd max]"
puts "worst hold slack [sta::worst_slack_cmd min]"
report_tns
