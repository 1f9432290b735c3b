# Units whose flops load straight from unit inputs need a hold buffer in
# front of nearly every such flop. The resizer stops at 20% more instances
# by default, which the client queues and the AXI manager pass in the hold
# repair after clock tree synthesis, so the cap is raised for every repair.
rename repair_timing_helper ovf_repair_timing_default

proc repair_timing_helper { args } {
  ovf_repair_timing_default {*}$args -max_buffer_percent 60
}
