foreach lib $::env(OVF_LIBS) {
  read_liberty $lib
}
read_verilog $::env(OVF_NETLIST)
link_design $::env(OVF_TOP)
read_sdc $::env(OVF_SDC)

# Before placement the reset net is one unbuffered net with thousands of
# sinks, so its recovery and removal checks mean nothing yet. Time data pins
# only.
set_false_path -from [get_ports rst_ni]

puts "SECTION worst_slack"
report_worst_slack -max -digits 3
puts "SECTION tns"
report_tns -digits 3
puts "SECTION failing_endpoints"
puts "failing endpoints [sta::endpoint_violation_count max]"
puts "SECTION paths"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout} -digits 3
