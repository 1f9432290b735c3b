foreach lib $::env(OVF_LIBS) {
  read_liberty $lib
}
read_verilog $::env(OVF_NETLIST)
link_design $::env(OVF_TOP)
read_sdc $::env(OVF_SDC)

# Before placement the reset net is one unbuffered net with thousands of
# sinks, so its recovery and removal checks mean nothing yet. Drop only the
# paths to the flops' reset pins. The reset also drives PREADY and the AXI
# readies and gates the R and B valids through logic, and those paths stay
# timed.
set async_pins [all_registers -async_pins]
if {[llength $async_pins] == 0} {
  error "prelayout_sta.tcl: no asynchronous flop pins found"
}
set_false_path -from [get_ports rst_ni] -to $async_pins

puts "SECTION worst_slack"
report_worst_slack -max -digits 3
puts "SECTION tns"
report_tns -digits 3
puts "SECTION failing_endpoints"
puts "failing endpoints [sta::endpoint_violation_count max]"
puts "SECTION paths"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout} -digits 3
